"""Acquisition sensitivity scenario, shared by the model Monte-Carlo test and the unit-harness
RTL test: composite GPS L1 C/A signals in band-buffer format, the job descriptor of the dwell,
the independent floating-point search on the same samples, the conversions between the unit's
hypotheses and code phase / Doppler, and the textbook detection probability the targets are
computed from.

Dwell (handset configuration, doc/testplan.rst "Acquisition sensitivity"): band rate
4.092 Msps, rate code 1 (2x: A = 2, two correlator samples per chip), one code (G = 1, C = 16
sections, H = 2,048 hypotheses, the whole code at half-chip spacing), ncoh = 16 blocks of 128
correlator samples (1.001 ms coherent), ncnc = 10 non-coherent intervals, eight bins of
500 Hz around 0 Hz (-2,000 .. +1,500 Hz), the replica phase chosen so that hypothesis h is code
phase h / 2 chips at the start sample.

Signal: the target satellite at the C/N0 under test plus three other C/A satellites at 38 to
44 dB-Hz, each with its own code phase, Doppler, carrier phase and 50 bit/s data bits at a
random bit phase, plus complex Gaussian noise of 4 LSB per component, rounded and clipped to
the band buffer's 5-bit components (-15 .. 15). C/N0 = amp^2 fs / (2 sigma^2).
"""

from __future__ import annotations

import math

import numpy as np

import acg_model
from acg_indep import hypothesis_distance
from acg_indep import search as float_search
from acg_model.signals import Satellite, satellite_signal

FS = 4.092e6
CHIP_HZ = 1.023e6
CODE_LEN = 1023
RATE = 1                      # 2x
A = 2
T = 128                       # handset gc_taps
S = 16
B = 8
H = S * T                     # one code
NCOH = 16
NCNC = 10
COH_SAMPLES = NCOH * T        # correlator samples per coherent interval
BIN_HZ = 500.0
SIGMA = 4.0                   # noise per component, LSB of the band buffer
COMP_MAX = 15                 # 5-bit components
CODE_RATE = int(round(CHIP_HZ / FS * 2 ** 32))   # 2^30: a quarter chip per band sample
RHO = (T - 1) * A * CODE_RATE                    # replica phase of h = T - 1 at m = 0
OTHER_CN0 = (38.0, 44.0)
DOPP_RANGE = (-2000.0, 1500.0)                   # the outer bin centres
PRNS = tuple(range(1, 33))
# Detection thresholds, chosen once from 200 noise-only jobs (seeds 1000 .. 1199) at a 0.2 %
# false-alarm design point (doc/testplan.rst, "Acquisition sensitivity") and fixed since: the
# model's and the unit's thr (12.4 fixed point: 2.0 times the floor) and the float search's
# peak-to-floor ratio.
THR_MODEL = 32
THR_FLOAT = 2.03


def word_of_hz(hz: float) -> int:
    """Carrier-rate word (cycles per band sample x 2^32, signed) of a frequency."""
    return int(round(hz / FS * 2 ** 32))


DOPP_STEP = word_of_hz(BIN_HZ)
DOPP_CENTRE = 0


def bin_hz(b: int) -> float:
    """Frequency of bin b of the unit (dopp_centre + (b - B/2) dopp_step)."""
    return (DOPP_CENTRE + (b - B // 2) * DOPP_STEP) / 2 ** 32 * FS


def bins_hz() -> np.ndarray:
    return np.array([bin_hz(b) for b in range(B)])


def hyp_phase(h: int, rho: int = RHO, code_rate: int = CODE_RATE) -> float:
    """Code phase (chips) at the dwell's start sample n0 of the unit's hypothesis h:
    rho + A (h - T + 1) code_rate, modulo the code length (acquisition page, "Hypothesis
    index")."""
    return ((rho + A * (h - T + 1) * code_rate) / 2 ** 32) % CODE_LEN


def amp_of_cn0(cn0_dbhz: float, sigma: float = SIGMA) -> float:
    return math.sqrt(10 ** (cn0_dbhz / 10) * 2 * sigma ** 2 / FS)


def dwell_band_samples() -> int:
    """Band samples a dwell reads: A (N T + T - 1)."""
    return A * (NCOH * NCNC * T + T - 1)


def composite(rng, target_prn: int | None, cn0_dbhz: float, n_samples: int | None = None,
              n_others: int = 3, dopp_range=DOPP_RANGE) -> tuple[np.ndarray, dict]:
    """Band samples (complex int64, index = band sample index from 0) and the truth of the
    target satellite (prn, code_phase at sample 0, doppler_hz, drawn within dopp_range);
    target_prn None: noise and the other satellites only."""
    n = dwell_band_samples() + 64 if n_samples is None else n_samples
    choices = [p for p in PRNS if p != target_prn]
    others = rng.choice(choices, n_others, replace=False)
    x = np.zeros(n, dtype=np.complex128)
    truth = None
    sats = []
    if target_prn is not None:
        sats.append((int(target_prn), cn0_dbhz))
    sats += [(int(p), float(rng.uniform(*OTHER_CN0))) for p in others]
    for k, (prn, cn0) in enumerate(sats):
        # A code phase over 20 periods places the data-bit edges at random.
        phase = float(rng.uniform(0, 20 * CODE_LEN))
        dopp = float(rng.uniform(*dopp_range)) if k == 0 else float(rng.uniform(-4000, 4000))
        sat = Satellite(chips=acg_model.gps_ca_chips(prn), chip_rate_hz=CHIP_HZ,
                        code_phase_chips=phase, doppler_hz=dopp, amplitude=amp_of_cn0(cn0),
                        data_bits=rng.integers(0, 2, 8, dtype=np.uint8), bit_period_codes=20,
                        carrier_phase_cycles=float(rng.uniform(0, 1)))
        x += satellite_signal(sat, FS, n)
        if k == 0 and target_prn is not None:
            truth = {"prn": prn, "code_phase": phase % CODE_LEN, "doppler_hz": dopp,
                     "cn0_dbhz": cn0}
    x += SIGMA * (rng.standard_normal(n) + 1j * rng.standard_normal(n))
    i = np.clip(np.rint(x.real), -COMP_MAX, COMP_MAX).astype(np.int64)
    q = np.clip(np.rint(x.imag), -COMP_MAX, COMP_MAX).astype(np.int64)
    return i + 1j * q, truth


def qthr_of(samples: np.ndarray) -> int:
    """Requantizer threshold at one standard deviation of a carrier-mixed correlator sample
    component: sqrt(A) sigma_s times the carrier table's amplitude of 63 (the threshold of a
    two-bit quantizer with levels 1 and 3 that loses least is close to one deviation)."""
    sigma_s = math.sqrt(float(np.mean(np.abs(samples.astype(np.complex128)) ** 2)) / 2)
    return int(round(math.sqrt(A) * sigma_s * 63))


def descriptor(prn: int, thr: int, qthr: int, n0: int = 0, tag: int = 0, **fields):
    """The dwell's job descriptor (start mode absolute)."""
    from acg_model import acq as macq
    codes = [macq.CodeDesc.lfsr(acg_model.gps_ca_gen_cfg(prn))] + \
        [macq.CodeDesc() for _ in range(3)]
    desc = dict(tag=tag, rate=RATE, groups=0, ncoh=NCOH, ncnc=NCNC, phase_count=H, thr=thr,
                qthr=qthr, start_idx=n0, dopp_centre=DOPP_CENTRE, dopp_step=DOPP_STEP,
                code_rate=CODE_RATE, rho_chip=RHO >> 32, rho_frac=RHO & 0xFFFFFFFF, codes=codes)
    desc.update(fields)
    return macq.Descriptor(**desc)


def float_reference(samples: np.ndarray, prn: int, n0: int = 0, keep_coherent=False,
                    ncoh: int = NCOH, ncnc: int = NCNC, bins=None):
    """The independent search on the same band samples: pre-sums of A, the unit's bins (or
    the frequencies `bins`), the unit's hypothesis grid (hypothesis h of both is code phase
    hyp_phase(h) at n0), ncoh blocks of T correlator samples coherent, ncnc intervals."""
    from acg_indep import gps_ca_code
    bins = bins_hz() if bins is None else bins
    return float_search(samples, FS, gps_ca_code(prn), CHIP_HZ, bins, ncoh * T, ncnc,
                        start=n0, presum=A, phase0=hyp_phase(0), n_hyp=H,
                        keep_coherent=keep_coherent)


def right_hypothesis(phase: float, dopp_bin: int, truth: dict, bins=None) -> bool:
    """Within half a chip of the true code phase and one bin of the bin nearest the true
    Doppler (bins: the bin frequencies, the unit's default grid if None)."""
    bins = bins_hz() if bins is None else bins
    near = int(np.argmin(np.abs(bins - truth["doppler_hz"])))
    return hypothesis_distance(phase, truth["code_phase"], CODE_LEN) <= 0.5 and \
        abs(dopp_bin - near) <= 1


def agrees(h_a: int, b_a: int, h_b: int, b_b: int) -> bool:
    """Two hypotheses of the same grid within half a chip (one hypothesis at two correlator
    samples per chip) and one bin."""
    return hypothesis_distance(hyp_phase(h_a), hyp_phase(h_b), CODE_LEN) <= 0.5 and \
        abs(b_a - b_b) <= 1


# ---- Textbook detection probability ---------------------------------------------------------
def _chi2_sf_even(x: float, m: int) -> float:
    """P(chi-square with 2m degrees of freedom > x): exp(-x/2) sum_{k<m} (x/2)^k / k!."""
    half = x / 2
    term = math.exp(-half)
    total = 0.0
    for k in range(m):
        if k:
            term *= half / k
        total += term
    return total


def square_law_threshold(k: int, pfa_cell: float) -> float:
    """Threshold x with P(chi2_{2k} > x) = pfa_cell (bisection)."""
    lo, hi = 0.0, 10.0 * k + 200.0
    for _ in range(200):
        mid = (lo + hi) / 2
        if _chi2_sf_even(mid, k) > pfa_cell:
            lo = mid
        else:
            hi = mid
    return hi


def square_law_pd(snr: float, k: int, thr: float) -> float:
    """P(noncentral chi2_{2k}(lambda = 2 k snr) > thr): the square-law detector of k
    non-coherent sums of a complex value with signal-to-noise ratio snr per sum, as the Poisson
    mixture sum_j Pois(j; k snr) P(chi2_{2(k+j)} > thr); each central tail is the previous one
    plus one term of the series."""
    lam_half = k * snr
    half = thr / 2
    log_half = math.log(half) if half > 0 else -math.inf
    tail = _chi2_sf_even(thr, k)
    total = 0.0
    j = 0
    limit = lam_half + 20 * math.sqrt(lam_half + 1) + 50
    while j <= limit:
        weight = math.exp(-lam_half + j * math.log(lam_half) - math.lgamma(j + 1)) \
            if lam_half > 0 else float(j == 0)
        total += weight * tail
        # P(chi2_{2(m+1)} > x) = P(chi2_{2m} > x) + exp(-x/2) (x/2)^m / m!, m = k + j.
        m = k + j
        tail += math.exp(-half + m * log_half - math.lgamma(m + 1))
        j += 1
    return min(1.0, total)


def theory_pd(cn0_dbhz: float, loss_db: float, pfa_job: float, cells: int = H * B,
              k: int = NCNC, t_coh: float = COH_SAMPLES * A / FS, grid: int = 16,
              bin_hz: float = BIN_HZ) -> float:
    """Detection probability of the ideal square-law detector for the dwell, averaged over a
    code phase uniform between two hypotheses (correlation triangle at two samples per chip:
    the nearer hypothesis lies 0 .. 0.25 chip off) and a Doppler uniform within half a bin of
    a bin centre (sinc of the coherent time), with the per-cell false-alarm probability
    pfa_job / cells and a further loss of loss_db."""
    thr = square_law_threshold(k, pfa_job / cells)
    snr0 = 10 ** ((cn0_dbhz - loss_db) / 10) * t_coh
    total = 0.0
    for ic in range(grid):
        delta = 0.25 * (ic + 0.5) / grid
        for jf in range(grid):
            f = bin_hz * ((jf + 0.5) / grid - 0.5)
            x = math.pi * f * t_coh
            sinc = math.sin(x) / x if x else 1.0
            total += square_law_pd(snr0 * ((1 - delta) * sinc) ** 2, k, thr)
    return total / grid ** 2


def data_edge_loss_db(t_coh: float, t_bit: float = 0.020) -> float:
    """Mean coherent power lost to data-bit edges: a fraction t_coh / t_bit of the intervals
    span a bit edge, half of those see a sign change, at a uniform position u, keeping
    (1 - 2u)^2 of the power, 1/3 on average."""
    changed = 0.5 * min(1.0, t_coh / t_bit)
    return 10 * math.log10(1.0 / (1.0 - changed * 2.0 / 3.0))


def amplitude_sum_tail_ratio(k: int, p_cell: float, norm: str = "exact",
                             step: float = 0.002) -> float:
    """The ratio r to its mean that the sum of k independent amplitudes of complex Gaussian
    noise exceeds with probability p_cell: the threshold on a cell's peak-to-floor ratio that
    a noise-only cell passes with that probability (the floor estimates the mean). norm
    "exact": the magnitude (Rayleigh); "ambm": the unit's alpha-max-plus-beta-min norm, the
    magnitude times max(|cos p|, |sin p|) + 3/8 min(|cos p|, |sin p|) for a uniform phase p.
    The distribution of the sum is the k-fold convolution of one amplitude's, computed on a
    grid of `step` (in units of the mean) by FFT."""
    x = (np.arange(int(6.0 / step)) + 0.5) * step
    if norm == "exact":
        gain = np.ones(1)
    elif norm == "ambm":
        p = (np.arange(4096) + 0.5) / 4096 * (math.pi / 2)
        gain = np.maximum(np.cos(p), np.sin(p)) + 0.375 * np.minimum(np.cos(p), np.sin(p))
    else:
        raise ValueError(f"unknown norm {norm!r}")
    gain = gain / gain.mean()
    sigma = 1.0 / math.sqrt(math.pi / 2)      # Rayleigh scale of a unit-mean magnitude
    pdf = np.zeros_like(x)
    for g in gain:
        r = x / g
        pdf += r / sigma ** 2 * np.exp(-r ** 2 / (2 * sigma ** 2)) / g
    pmf = pdf / pdf.sum()
    size = 1 << int(math.ceil(math.log2(len(x) * k + 1)))
    total = np.fft.irfft(np.fft.rfft(pmf, size) ** k, size)[:len(x) * k]
    tail = np.cumsum(np.clip(total, 0.0, None)[::-1])[::-1]
    index = int(np.argmax(tail < p_cell))
    # Bin i of the k-fold sum holds values near (i + k / 2) step.
    return (index + k / 2) * step / k


def _bessel_i(order: int, z: float) -> float:
    """Modified Bessel function I_order(z) by its power series (z below about 100)."""
    term = (z / 2) ** order / math.factorial(order)
    total = term
    k = 0
    while term > 1e-17 * total:
        k += 1
        term *= (z / 2) ** 2 / (k * (k + order))
        total += term
    return total


def rice_mean_ratio(snr: float) -> float:
    """E|s + n| / E|n| for complex Gaussian n and |s|^2 / E|n|^2 = snr: the Laguerre
    polynomial L_1/2(-snr) = exp(-snr/2) ((1 + snr) I0(snr/2) + snr I1(snr/2))."""
    z = snr / 2
    return math.exp(-z) * ((1 + snr) * _bessel_i(0, z) + snr * _bessel_i(1, z))


def snr_of_mean_ratio(ratio: float) -> float:
    """The snr whose Rice-to-Rayleigh mean ratio is ratio (bisection; 0 below ratio 1)."""
    if ratio <= 1.0:
        return 0.0
    lo, hi = 0.0, 150.0
    for _ in range(100):
        mid = (lo + hi) / 2
        if rice_mean_ratio(mid) < ratio:
            lo = mid
        else:
            hi = mid
    return (lo + hi) / 2


def lower_bound(p: float, trials: int, z: float = 2.0) -> float:
    """p less z binomial standard errors of a rate measured over trials (never below 0)."""
    return max(0.0, p - z * math.sqrt(p * (1 - p) / trials))
