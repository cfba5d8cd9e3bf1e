"""A synthetic signal whose code phase follows the unit page's hypothesis formula for a chosen
(g, h0, b0) is found there: the peak list's first entry is (g, h0, b0), the map's maximum too,
and a hypothesis beyond phase_count stays in the map but leaves the peak list. The signal is
floating point (code, BOC, carrier, Gaussian noise), rounded to band-sample integers."""

import numpy as np
import pytest
from acq_cases import signal

from acg_model import acq, codes


def search(cfg, *, groups, rate, g0, h0, b0, boc=False, mem_code=False, phase_count=None,
           n0=200, ncoh=8, ncnc=2, seed=0):
    cfg = acq.acq_cfg(cfg)
    A = 4 >> rate
    G = 1 << groups
    H = cfg.H(groups)
    code_rate = 1 << 30 if not boc else 1 << 28  # 0.25 or 0.0625 chip per band sample
    prns = [3 + 5 * k for k in range(G)]
    code_chips = [codes.gps_ca_chips(p) for p in prns]
    mem = acq.SparseMemory()
    descs = []
    for g, prn in enumerate(prns):
        if mem_code:
            addr = 0x1000 * (g + 1)
            mem.write(addr, np.packbits(code_chips[g], bitorder="little").tobytes())
            descs.append(acq.CodeDesc.memory(addr, 1023, boc_en=int(boc)))
        else:
            descs.append(acq.CodeDesc.lfsr(codes.gps_ca_gen_cfg(prn), boc_en=int(boc)))
    descs += [acq.CodeDesc() for _ in range(4 - G)]
    step = (1 << 32) // (2 * ncoh * cfg.T * A)
    centre = 0x0123_4567
    rho = (17 << 32) | 0x4000_0000
    desc = acq.Descriptor(tag=1, rate=rate, groups=groups, ncoh=ncoh, ncnc=ncnc,
                          phase_count=H if phase_count is None else phase_count, thr=16 * 2,
                          qthr=4, start_idx=n0, dopp_centre=centre, dopp_step=step,
                          code_rate=code_rate, rho_chip=rho >> 32, rho_frac=rho & 0xFFFF_FFFF,
                          codes=descs)
    assert acq.check_descriptor(desc, cfg) is None
    # The hypothesis formula: code phase(n) = rho + (n - n0 + A (h0 - T + 1)) code_rate.
    phase0 = rho + (-n0 + A * (h0 - cfg.T + 1)) * code_rate
    n_samples = n0 + A * (ncoh * ncnc * cfg.T + cfg.T) + 64
    x = signal(n_samples, code_chips[g0], boc=boc, code_phase0=phase0, code_rate=code_rate,
               carrier_word=centre + (b0 - cfg.B // 2) * step, amp=3.0, sigma=3.0, seed=seed)
    dwell = acq.dwell_from_descriptor(desc, cfg, n0, mem=mem)
    return acq.run_dwell(x, dwell, cfg), cfg


@pytest.mark.parametrize("cfg,groups,rate,g0,h0,b0", [
    ("wearable", 0, 0, 0, 50, 3),
    ("wearable", 1, 1, 1, 37, 1),
    ("handset", 0, 2, 0, 700, 5),
    ("handset", 2, 1, 2, 300, 4),
    ("handset", 1, 2, 1, 1000, 3),
])
def test_peak_at_predicted_hypothesis(cfg, groups, rate, g0, h0, b0):
    res, acfg = search(cfg, groups=groups, rate=rate, g0=g0, h0=h0, b0=b0, seed=h0)
    p = res.peaks[0]
    assert (p.g, p.h, p.b) == (g0, h0, b0)
    m = res.map()
    assert np.unravel_index(np.argmax(m), m.shape) == (g0, h0, b0)
    assert res.detected


def test_boc_memory_code_peak():
    res, _ = search("handset", groups=0, rate=2, g0=0, h0=333, b0=4, boc=True, mem_code=True,
                    seed=5)
    p = res.peaks[0]
    assert (p.g, p.h, p.b) == (0, 333, 4)


def test_phase_count_limits_peaks_not_map():
    res, _ = search("wearable", groups=0, rate=0, g0=0, h0=100, b0=2, phase_count=90, seed=9)
    assert all(p.h < 90 for p in res.peaks)
    m = res.map()
    assert np.unravel_index(np.argmax(m), m.shape) == (0, 100, 2)
    assert m[0, 100, 2] > res.peaks[0].amp
