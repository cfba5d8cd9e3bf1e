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


def signal(n_samples, chips, *, boc, code_phase0, code_rate, carrier_word, amp, sigma, seed):
    """Floating-point samples rounded to integers: code phase at band sample n is
    code_phase0 + n code_rate (chips x 2^32), the carrier advances carrier_word / 2^32 cycles
    per sample, plus complex Gaussian noise of sigma per component."""
    n = np.arange(n_samples, dtype=np.int64)
    span = len(chips) << 32
    phase = (code_phase0 + n * code_rate) % span
    bit = chips[phase >> 32].astype(np.int64)
    if boc:
        bit ^= (phase >> 31) & 1
    word = params.to_signed(int(carrier_word) & 0xFFFF_FFFF, 32)
    s = amp * (1 - 2 * bit) * np.exp(2j * np.pi * word / 2 ** 32 * n)
    rng = np.random.default_rng(seed)
    s = s + rng.normal(0, sigma, n_samples) + 1j * rng.normal(0, sigma, n_samples)
    return np.clip(np.rint(s.real), -15, 15) + 1j * np.clip(np.rint(s.imag), -15, 15)


def signal_job(cfg="wearable", *, h0=50, b0=3, rate=0, ncoh=8, ncnc=2, n0=200, code_len=511,
               rho_chip=17, handover=1, thr=32, seed=0, extra=2000, **fields):
    """A one-code job on a C/A code truncated to code_len, with a signal at (0, h0, b0) by the
    hypothesis formula. Returns (samples, descriptor, phase) with phase(n) the signal's code
    phase at band sample n."""
    from acg_model import codes
    cfg = acq.acq_cfg(cfg)
    A = 4 >> rate
    gen = dict(codes.gps_ca_gen_cfg(7), code_len=code_len)
    chips = codes.gold_chips(gen)
    code_rate = 1 << 30
    step = (1 << 32) // (2 * ncoh * cfg.T * A)
    centre = 0x0123_4567
    rho = rho_chip << 32
    desc = acq.Descriptor(tag=0x31, rate=rate, ncoh=ncoh, ncnc=ncnc, phase_count=cfg.H(0),
                          thr=thr, qthr=4, start_idx=n0, dopp_centre=centre, dopp_step=step,
                          code_rate=code_rate, rho_chip=rho_chip, handover=handover,
                          codes=[acq.CodeDesc.lfsr(gen, templ=2)] + [acq.CodeDesc()] * 3)
    for k, v in fields.items():
        setattr(desc, k, v)
    phase0 = rho + (-n0 + A * (h0 - cfg.T + 1)) * code_rate
    n_samples = n0 + 2 * A * (ncoh * ncnc * cfg.T + cfg.T) + extra
    x = signal(n_samples, chips, boc=False, code_phase0=phase0, code_rate=code_rate,
               carrier_word=centre + (b0 - cfg.B // 2) * step, amp=3.0, sigma=3.0, seed=seed)

    def phase(n):
        return (phase0 + n * code_rate) % (code_len << 32)
    return x, desc, phase


TEMPLATES = [acq.HoTemplate(epoch_periods=1 + t, profile=t, tap_spacing=t % 4, sec_len=t,
                            sec_code=0x55 * t) for t in range(4)]
