"""Self-checks of the independent floating-point acquisition search (acg_indep.search) on
synthetic signals built here with NumPy: the FFT correlation against a direct sum, the exact
peak value of a noise-free signal on a hypothesis and a bin, the noise floor against the
Rayleigh mean, the best hypothesis (code, code phase within half a chip, Doppler bin) of noisy
signals at band rate and with pre-sums, BOC(1,1) and several codes, a signal away from the
bin grid and the data-bit sign, and a detection ratio that separates signal from noise."""

import math

import numpy as np
import pytest

from acg_indep import gps_ca_code, hypothesis_distance, replica, search

FS = 4.092e6
CHIP_HZ = 1.023e6
BINS = np.arange(-4, 4) * 500.0 + 250.0


def signal(code, theta, doppler_hz, n, amp=1.0, boc=False, bit_flip_at=None, phi=0.3):
    """amp * c(theta + k R) exp(j 2 pi (f k / fs + phi)), the sign flipped from sample
    bit_flip_at on."""
    x = amp * replica(code, theta, CHIP_HZ / FS, n, boc)
    x = x * np.exp(2j * np.pi * (doppler_hz * np.arange(n) / FS + phi))
    if bit_flip_at is not None:
        x[bit_flip_at:] *= -1
    return x


def noise(rng, n, sigma=1.0):
    return sigma * (rng.standard_normal(n) + 1j * rng.standard_normal(n))


def test_fft_equals_direct_sum():
    rng = np.random.default_rng(1)
    codes = [rng.integers(0, 2, 300, dtype=np.uint8), rng.integers(0, 2, 300, dtype=np.uint8)]
    s = noise(rng, 3000)
    freqs = np.array([-700.0, 0.0, 1300.0])
    presum, coh, nnc, start, phase0 = 2, 256, 3, 17, 12.375
    res = search(s, FS, codes, CHIP_HZ, freqs, coh, nnc, start=start, presum=presum,
                 boc=[False, True], phase0=phase0, n_hyp=40, keep_coherent=True)
    step = CHIP_HZ * presum / FS
    k = np.arange(coh * nnc * presum)
    for g in range(2):
        for b, f in enumerate(freqs):
            mixed = s[start:start + len(k)] * np.exp(-2j * np.pi * f * k / FS)
            x = mixed.reshape(-1, presum).sum(axis=1)
            for h in (0, 1, 17, 39):
                total = 0.0
                for q in range(nnc):
                    r = replica(codes[g], phase0 + (q * coh + h) * step, step, coh, g == 1)
                    c = np.sum(x[q * coh:(q + 1) * coh] * r)
                    assert abs(c - res.coherent[q, g, b, h]) < 1e-9 * max(1.0, abs(c))
                    total += abs(c)
                assert math.isclose(total, res.ncs[g, b, h], rel_tol=1e-12)


@pytest.mark.parametrize("presum", (1, 2, 4))
def test_noise_free_peak_is_exact(presum):
    code = gps_ca_code(5)
    step = CHIP_HZ * presum / FS
    h0 = 301
    # A whole chip at hypothesis 0: every pre-sum lies within one chip.
    theta = 3.0 + h0 * step
    coh, nnc = 4092 // presum, 3
    s = signal(code, theta, BINS[5], coh * nnc * presum + 100, amp=0.7)
    res = search(s, FS, code, CHIP_HZ, BINS, coh, nnc, presum=presum, phase0=3.0)
    best = res.best()
    assert (best["bin"], best["hyp"]) == (5, h0)
    # Every sample adds amp with the carrier removed: the coherent value is amp L presum.
    assert math.isclose(best["value"], 0.7 * coh * presum * nnc, rel_tol=1e-9)
    assert math.isclose(res.code_phase(h0), theta % 1023, abs_tol=1e-9)


def test_noise_floor_is_rayleigh_mean():
    rng = np.random.default_rng(2)
    coh, nnc, sigma = 2046, 10, 1.5
    s = noise(rng, coh * nnc * 2, sigma)
    res = search(s, FS, gps_ca_code(9), CHIP_HZ, BINS, coh, nnc, presum=2)
    # A coherent value sums coh pre-sums of 2 samples: complex Gaussian of variance
    # 2 sigma^2 * 2 coh, magnitude mean sqrt(pi/4 * variance).
    expect = nnc * math.sqrt(math.pi / 4 * 2 * sigma ** 2 * 2 * coh)
    assert abs(res.floor() / expect - 1.0) < 0.01


@pytest.mark.parametrize("prn,theta,dopp,presum", [
    (1, 100.25, 1750.0, 1), (7, 700.6, -1250.0, 2), (19, 0.2, 250.0, 2), (24, 1022.8, -250.0, 4),
    (3, 512.0, 1500.0, 2)])
def test_best_hypothesis_in_noise(prn, theta, dopp, presum):
    rng = np.random.default_rng(prn)
    coh, nnc = 4092 // presum, 5
    n = coh * nnc * presum
    # 40 dB-Hz against noise of 1 per component at 4.092 Msps: amp^2 / (2 fs) = 10^4.
    amp = math.sqrt(1e4 * 2 / FS)
    s = signal(gps_ca_code(prn), theta, dopp, n, amp) + signal(gps_ca_code(prn % 32 + 1), 40.0,
                                                                -1000.0, n, amp) + noise(rng, n)
    res = search(s, FS, gps_ca_code(prn), CHIP_HZ, BINS, coh, nnc, presum=presum)
    best = res.best()
    assert hypothesis_distance(best["code_phase"], theta, 1023) <= 0.5
    assert abs(best["doppler_hz"] - dopp) <= 250.0
    assert best["ratio"] > 2.5


def test_between_bins_and_data_bit():
    rng = np.random.default_rng(3)
    coh, nnc = 2046, 4
    n = coh * nnc * 2
    amp = math.sqrt(10 ** 4.5 * 2 / FS)
    # 125 Hz from the nearest bin and a data-bit change in the second interval.
    s = signal(gps_ca_code(11), 333.3, 875.0, n, amp, bit_flip_at=coh * 2 + 1500) \
        + noise(rng, n)
    best = search(s, FS, gps_ca_code(11), CHIP_HZ, BINS, coh, nnc, presum=2).best()
    assert hypothesis_distance(best["code_phase"], 333.3, 1023) <= 0.5
    assert best["doppler_hz"] in (750.0,)


def test_boc_and_code_index():
    rng = np.random.default_rng(4)
    codes = [rng.integers(0, 2, 4092, dtype=np.uint8) for _ in range(2)]
    coh, nnc = 4092 * 2, 2           # BOC(1,1) needs two samples per chip at least: presum 1
    n = coh * nnc
    fs = 8.184e6
    amp = math.sqrt(10 ** 4.5 * 2 / fs)
    k = np.arange(n)
    theta = 2047.6
    x = amp * replica(codes[1], theta, CHIP_HZ / fs, n, True) * np.exp(2j * np.pi * -500 * k / fs)
    s = x + noise(rng, n)
    res = search(s, fs, codes, CHIP_HZ, [-1000.0, -500.0, 0.0, 500.0], coh, nnc, boc=True)
    best = res.best()
    assert best["code"] == 1
    assert hypothesis_distance(best["code_phase"], theta, 4092) <= 0.25
    assert best["doppler_hz"] == -500.0
    # Without the subcarrier in the replica the same signal gives no clear peak.
    plain = search(s, fs, codes, CHIP_HZ, [-1000.0, -500.0, 0.0, 500.0], coh, nnc, boc=False)
    assert plain.ratio() < 0.6 * best["ratio"]


def test_ratio_separates_signal_from_noise():
    rng = np.random.default_rng(5)
    coh, nnc = 2046, 10
    n = coh * nnc * 2
    noise_ratios = [search(noise(rng, n), FS, gps_ca_code(2), CHIP_HZ, BINS, coh, nnc,
                           presum=2).ratio() for _ in range(5)]
    amp = math.sqrt(10 ** 4.0 * 2 / FS)
    sig_ratio = search(signal(gps_ca_code(2), 10.0, -1250.0, n, amp) + noise(rng, n), FS,
                       gps_ca_code(2), CHIP_HZ, BINS, coh, nnc, presum=2).ratio()
    # Noise only: 16,384 sums of ten Rayleigh magnitudes, each of relative spread
    # sqrt(4 / pi - 1) / sqrt(10) = 0.165; the largest lies about 4.5 spreads above the mean.
    assert 1.5 < min(noise_ratios) and max(noise_ratios) < 2.1
    assert sig_ratio > 1.5 * max(noise_ratios)


def test_too_few_samples():
    with pytest.raises(ValueError):
        search(np.zeros(100, complex), FS, gps_ca_code(1), CHIP_HZ, [0.0], 64, 2)


def test_hypothesis_distance_wraps():
    assert hypothesis_distance(0.1, 1022.9, 1023) == pytest.approx(0.2)
    assert hypothesis_distance(511.0, 0.0, 1023) == pytest.approx(511.0)
