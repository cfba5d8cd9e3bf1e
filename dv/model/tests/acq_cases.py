"""Shared inputs of the acquisition self-checks: small configurations (the unit page's
formulas hold for any power-of-two sizes) and random dwells."""

from __future__ import annotations

import numpy as np

from acg_model import acq, acq_desc, params

# Small sizes for the scalar reference; P = S B / U is 1 for SMALL_A and 2 for SMALL_B.
SMALL_A = {**params.CFG_WEARABLE, "gc_sections": 4, "gc_taps": 16, "doppler_bins": 4,
           "gc_codes_max": 4, "acq_code_chips": 512}
SMALL_B = {**params.CFG_WEARABLE, "gc_sections": 8, "gc_taps": 16, "doppler_bins": 4,
           "gc_codes_max": 2, "acq_code_chips": 256}


def random_dwell(rng, cfg, groups: int, rate: int, *, bypass=False, n0=None, ncoh=None,
                 ncnc=None) -> acq.Dwell:
    cfg = acq.acq_cfg(cfg)
    G = 1 << groups
    H = cfg.H(groups)
    chips = []
    for _ in range(G):
        code_len = int(rng.integers(acq_desc.CODE_LEN_MIN_ACQ, cfg.K // G + 1))
        chips.append(rng.integers(0, 2, code_len).astype(np.uint8))
    return acq.Dwell(
        n0=int(rng.integers(0, 50)) if n0 is None else n0, rate=rate, groups=groups,
        code_rate=int(rng.integers(1, params.CODE_RATE_MAX + 1)),
        dopp_centre=int(rng.integers(0, 1 << 32)),
        dopp_step=int(rng.integers(-(1 << 28), 1 << 28)) & 0xFFFF_FFFF,
        qthr=int(rng.integers(0, 200)), phase_count=int(rng.integers(1, H + 1)),
        ncoh=int(rng.integers(1, 4)) if ncoh is None else ncoh,
        ncnc=int(rng.integers(1, 4)) if ncnc is None else ncnc,
        rho=[int(rng.integers(0, 1 << 46)) for _ in range(G)], chips=chips,
        boc_en=[int(rng.integers(0, 2)) for _ in range(G)], thr=int(rng.integers(0, 400)),
        map_shift=int(rng.integers(0, 4)), map_dump=1, bypass=int(bypass),
        tag=int(rng.integers(0, 256)))


def random_samples(rng, n: int, lim: int = 15) -> np.ndarray:
    return rng.integers(-lim, lim + 1, n) + 1j * rng.integers(-lim, lim + 1, n)


def slow_params(dwell: acq.Dwell, cfg) -> dict:
    cfg = acq.acq_cfg(cfg)
    return {"S": cfg.S, "T": cfg.T, "B": cfg.B, "n0": dwell.n0, "rate": dwell.rate,
            "groups": dwell.groups, "code_rate": dwell.code_rate,
            "dopp_centre": dwell.dopp_centre, "dopp_step": dwell.dopp_step, "qthr": dwell.qthr,
            "phase_count": dwell.phase_count, "ncoh": dwell.ncoh, "ncnc": dwell.ncnc,
            "thr": dwell.thr, "bypass": dwell.bypass, "rho": list(dwell.rho),
            "chips": [[int(c) for c in ch] for ch in dwell.chips], "boc": list(dwell.boc_en)}
