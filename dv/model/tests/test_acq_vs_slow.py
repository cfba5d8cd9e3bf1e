"""The vectorized dwell against slow_acq.py, the scalar re-derivation of the unit page: every
correlator sample, final map value, coherent value, peak, floor, detection, replica end and
period start, and the map records in the scalar dump order, over both section arrangements
(one code over all sections, several codes over fewer), every rate, with and without bypass,
BOC, one-bit requantization, P = 1 and P = 2, and the two shipped configurations."""

import numpy as np
import pytest
from acq_cases import SMALL_A, SMALL_B, random_dwell, random_samples, slow_params
from slow_acq import slow_dwell

from acg_model import acq, acq_dwell


def _compare(cfg, dwell, seed, coh_bits=24, ncoh_bits=32):
    cfg = acq.acq_cfg(cfg)
    rng = np.random.default_rng(seed + 1000)
    last = acq.dwell_samples(dwell, cfg)[1]
    x = random_samples(rng, last + 1 + int(rng.integers(0, 20)))
    res = acq.run_dwell(x, dwell, cfg, keep=True)
    ref = slow_dwell(x.real.astype(int).tolist(), x.imag.astype(int).tolist(),
                     {**slow_params(dwell, cfg), "coh_bits": coh_bits, "ncoh_bits": ncoh_bits})
    xi, xq = res.x
    assert list(zip(xi.tolist(), xq.tolist())) == ref["x"]
    G = 1 << dwell.groups
    H = cfg.H(dwell.groups)
    for q, (ci, cq) in enumerate(res.coherent):
        by_i = acq.map_by_hypothesis(ci, cfg, dwell.groups)
        by_q = acq.map_by_hypothesis(cq, cfg, dwell.groups)
        got = {(g, h, b): (int(by_i[g, h, b]), int(by_q[g, h, b]))
               for g in range(G) for h in range(H) for b in range(cfg.B)}
        assert got == ref["coherent"][q], f"interval {q}"
    assert len(res.coherent) == dwell.ncnc
    assert res.rho_end == ref["rho_end"]
    assert [(w.found, w.m, w.p) if w.found else (False, 0, 0) for w in res.wrap] == ref["wrap"]
    if dwell.bypass:
        assert res.final is None and res.peaks == [] and not res.detected
        values = []
        for rec in res.records:
            head, v = acq.map_record_values(rec, cfg)
            assert head["fmt"] == 1
            values.append(v)
        assert len(res.records) == cfg.B * dwell.ncnc
        for q in range(dwell.ncnc):
            got = np.concatenate(values[q * cfg.B:(q + 1) * cfg.B])
            lim = 2 ** 15 - 1
            want = [[max(-lim, min(lim, c >> dwell.map_shift))
                     for c in ref["coherent"][q][key]] for key in ref["dump"]]
            assert got.tolist() == want
        return
    m = res.map()
    got = {(g, h, b): int(m[g, h, b]) for g in range(G) for h in range(H) for b in range(cfg.B)}
    assert got == ref["final"]
    assert [(p.g, p.h, p.b, p.amp) for p in res.peaks] == ref["peaks"]
    assert res.floor == ref["floor"]
    assert res.detected == ref["detected"]
    values = np.concatenate([acq.map_record_values(rec, cfg)[1] for rec in res.records])
    want = [min(2 ** 16 - 1, ref["final"][key] >> dwell.map_shift) for key in ref["dump"]]
    assert values.tolist() == want


CASES = [(k, name, cfg, groups, rate)
         for k, (name, cfg) in enumerate((("small_a", SMALL_A), ("small_b", SMALL_B),
                                          ("wearable", "wearable")))
         for groups in range(acq.acq_cfg(cfg).log2_gmax + 1)
         for rate in range(3)]


@pytest.mark.parametrize("k,name,cfg,groups,rate", CASES)
def test_dwell_vs_scalar(k, name, cfg, groups, rate):
    seed = 100 * k + 10 * groups + rate
    rng = np.random.default_rng(seed)
    _compare(cfg, random_dwell(rng, cfg, groups, rate), seed)


@pytest.mark.parametrize("groups", [0, 1, 2])
def test_bypass_vs_scalar(groups):
    rng = np.random.default_rng(50 + groups)
    _compare(SMALL_A, random_dwell(rng, SMALL_A, groups, groups % 3, bypass=True), 50 + groups)


def test_one_bit_and_boc():
    rng = np.random.default_rng(77)
    dwell = random_dwell(rng, SMALL_A, 1, 1)
    dwell.qthr = 0
    dwell.boc_en = [1, 1]
    _compare(SMALL_A, dwell, 77)


@pytest.mark.parametrize("groups,rate", [(0, 2), (2, 0)])
def test_handset_vs_scalar(groups, rate):
    rng = np.random.default_rng(90 + groups)
    _compare("handset", random_dwell(rng, "handset", groups, rate, ncoh=1, ncnc=2), 90 + groups)


def test_random_sweep():
    # Many small random dwells, random sizes of intervals, long enough for several chunks.
    for seed in range(12):
        rng = np.random.default_rng(300 + seed)
        cfg = (SMALL_A, SMALL_B)[seed % 2]
        groups = int(rng.integers(0, acq.acq_cfg(cfg).log2_gmax + 1))
        _compare(cfg, random_dwell(rng, cfg, groups, int(rng.integers(0, 3)),
                                   bypass=bool(seed % 5 == 4)), 300 + seed)


def test_long_interval_vs_scalar():
    # 40 blocks per interval: more than one vectorized chunk per interval.
    rng = np.random.default_rng(400)
    _compare(SMALL_A, random_dwell(rng, SMALL_A, 1, 2, ncoh=40, ncnc=2), 400)


def test_saturation_vs_scalar(monkeypatch):
    # The coherent and non-coherent widths narrowed in the model and in the scalar reference
    # alike, so that sat_24 and usat_32 act within a short dwell.
    monkeypatch.setattr(acq_dwell, "COH_MAX", 2 ** 6 - 1)
    monkeypatch.setattr(acq_dwell, "NCOH_MAX", 2 ** 7 - 1)
    for seed in range(3):
        rng = np.random.default_rng(500 + seed)
        dwell = random_dwell(rng, SMALL_A, seed % 3, 0, ncoh=6, ncnc=3)
        dwell.dopp_centre = 0
        dwell.dopp_step = 0
        _compare(SMALL_A, dwell, 500 + seed, coh_bits=7, ncoh_bits=7)
