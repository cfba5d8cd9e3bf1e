"""Acquisition sensitivity of the bit-exact model against the independent floating-point
search (doc/testplan.rst, "Acquisition sensitivity").

The same composite signals (dv/env/acq/acq_sens.py: the target GPS L1 C/A satellite at 45, 40,
35 and 30 dB-Hz with three other satellites, data bits and noise, in the band buffer's 5-bit
format) go through the model's dwell (acg_model.acq.run_dwell, the handset configuration,
2x rate, 16 blocks of 128 correlator samples coherent x 10 non-coherent, eight 500 Hz bins)
and through acg_indep.search on the same hypothesis and bin grid. Printed, one line each:
detection rate (detected with peak 0 within half a chip and one bin of the injected signal)
per C/N0 and false-alarm rate on noise only, for the model (FIGURE acq_pd_*, acq_pfa) and the
float search (FIGURE acq_float_pd_*, acq_float_pfa), the implementation loss of the model's
fixed-point chain against the float search (FIGURE acq_impl_loss), and the agreement of the
two peaks. Targets (testplan): the false-alarm rate at most 1 % per job; the detection rate at
least the ideal square-law detector's for the dwell (threshold for a 0.2 % false-alarm
design point over the map's cells, code-phase and Doppler straddle averaged) with the loss
budget of each chain, less two binomial standard errors of the trial count; the
implementation loss at most 1.2 dB.

Thresholds (acq_sens.THR_MODEL, THR_FLOAT), chosen once from 200 noise-only jobs (seeds
1000 .. 1199, not used here) for the 0.2 % design point of a Gumbel fit to their peak-to-floor
ratios, and fixed since.

The 30 dB-Hz point of that dwell cannot fail (the textbook probability is near 0): a longer
dwell, derived from the same textbook detector before it was run (testplan, "Acquisition
sensitivity", "Long dwell"), gives it a target: 4.004 ms coherent (64 blocks) x 20
non-coherent (80 ms), eight 125 Hz bins around the assisted Doppler, thresholds from the
distribution of a sum of 20 noise amplitudes at the same design point. Printed: FIGURE
acq_pd_30dbhz_80ms, acq_float_pd_30dbhz_80ms (30 signals), acq_pfa_80ms, acq_float_pfa_80ms
(20 noise-only jobs), and the noise cells' exceedance of the 10^-3 per-cell threshold against
its expectation.
"""

from __future__ import annotations

import math
import sys
import time
from pathlib import Path

import numpy as np
import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[2]))  # dv/: the scenario helper

from env.acq import acq_sens as sc  # noqa: E402

CFG = "handset"
THR_MODEL = sc.THR_MODEL
THR_FLOAT = sc.THR_FLOAT
PFA_DESIGN = 0.002
PFA_TARGET = 0.01
IMPL_LOSS_TARGET_DB = 1.2
# Losses beyond the straddle that theory_pd averages: data-bit edges within the dwell
# (0.15 dB on average for 20 ms bits and a 10 ms dwell) and the detector law (the searches sum
# magnitudes, the formula squares them: 0.2 dB); the model adds the fixed-point chain's budget.
LOSS_FLOAT_DB = 0.35
LOSS_MODEL_DB = LOSS_FLOAT_DB + IMPL_LOSS_TARGET_DB
CN0S = (45, 40, 35, 30)
TRIALS = {45: 30, 40: 30, 35: 60, 30: 30}
NOISE_TRIALS = 150
# Measurement seeds: per C/N0 20000 + 1000 cn0 + k, noise only 5000 + k.
EXCLUDE = 4              # hypotheses either side of the true one left out of the noise mean

# ---- Long dwell for the 30 dB-Hz point (testplan, "Acquisition sensitivity", "Long dwell") ----
LONG_NCOH = 64                      # 4.004 ms coherent at 2x
LONG_NCNC = 20                      # 80 ms
LONG_BIN_HZ = 125.0                 # half of 1 / T_coh
LONG_CN0 = 30
LONG_TRIALS = 30
LONG_NOISE_TRIALS = 20
LONG_T_COH = LONG_NCOH * sc.T * sc.A / sc.FS
LONG_STEP = sc.word_of_hz(LONG_BIN_HZ)
LONG_BINS = np.array([(b - sc.B // 2) * LONG_STEP / 2 ** 32 * sc.FS for b in range(sc.B)])
LONG_DOPP = (float(LONG_BINS[0]), float(LONG_BINS[-1]))     # within the outer bin centres
CELLS = sc.H * sc.B
# Budgets: data-bit edges of 4 ms intervals (acq_sens.data_edge_loss_db: 0.30 dB) and the
# detector law (0.2 dB); the model adds its implementation-loss target.
LONG_LOSS_FLOAT_DB = sc.data_edge_loss_db(LONG_T_COH) + 0.2
LONG_LOSS_MODEL_DB = LONG_LOSS_FLOAT_DB + IMPL_LOSS_TARGET_DB
# Thresholds: the peak-to-floor ratio one noise cell passes with PFA_DESIGN / CELLS.
LONG_RATIO_FLOAT = sc.amplitude_sum_tail_ratio(LONG_NCNC, PFA_DESIGN / CELLS, "exact")
LONG_THR_MODEL = math.ceil(16 * sc.amplitude_sum_tail_ratio(LONG_NCNC, PFA_DESIGN / CELLS,
                                                            "ambm"))
# The noise cells above the ratio of a 10^-3 per-cell probability: count within +-30 % of
# the expectation (the cells of a map are correlated, which widens the count's spread).
TAIL_P = 1e-3
TAIL_TOLERANCE = 0.3
# Seeds: signals 40000 + k, noise only 45000 + k.


def model_dwell(samples, prn, qthr):
    from acg_model import acq as macq
    desc = sc.descriptor(prn, THR_MODEL, qthr)
    dwell = macq.dwell_from_descriptor(desc, CFG, 0)
    return macq.run_dwell(samples, dwell, CFG)


def true_cell(truth):
    h = int(round(2 * truth["code_phase"])) % (2 * sc.CODE_LEN)
    b = int(np.argmin(np.abs(sc.bins_hz() - truth["doppler_hz"])))
    return h, b


def noise_mean(values: np.ndarray, h: int) -> float:
    """Mean of a (H, B) map without the hypotheses within EXCLUDE of h (circularly)."""
    keep = np.ones(values.shape[0], dtype=bool)
    for d in range(-EXCLUDE, EXCLUDE + 1):
        keep[(h + d) % values.shape[0]] = False
    return float(np.mean(values[keep]))


def say(capsys, text: str) -> None:
    """Print past pytest's capture, so that the figures show in every run."""
    with capsys.disabled():
        print(text, flush=True)


def figure(capsys, name: str, value: float, unit: str, relation: str, target: float,
           digits: int = 1) -> None:
    say(capsys, f"FIGURE {name} {value:.{digits}f} {unit} target {relation}{target:.{digits}f}")


@pytest.fixture(scope="module", name="campaign")
def fixture_campaign():
    t0 = time.monotonic()
    out = {"pd": {}, "agree": {}, "snr": [], "pfa": {}}
    for cn0 in CN0S:
        hits = {"model": 0, "float": 0}
        both = agree = 0
        for k in range(TRIALS[cn0]):
            rng = np.random.default_rng(20000 + 1000 * cn0 + k)
            prn = int(rng.integers(1, 33))
            samples, truth = sc.composite(rng, prn, cn0)
            res = model_dwell(samples, prn, sc.qthr_of(samples))
            ref = sc.float_reference(samples, prn)
            best = ref.best()
            f_det = best["ratio"] >= THR_FLOAT
            m_det = bool(res.detected)
            p0 = res.peaks[0] if res.peaks else None
            if m_det and sc.right_hypothesis(sc.hyp_phase(p0.h), p0.b, truth):
                hits["model"] += 1
            if f_det and sc.right_hypothesis(best["code_phase"], best["bin"], truth):
                hits["float"] += 1
            if m_det and f_det:
                both += 1
                agree += sc.agrees(p0.h, p0.b, best["hyp"], best["bin"])
            if cn0 >= 40:
                # Mean-amplitude ratio of the true cell to the noise, per chain.
                h, b = true_cell(truth)
                fmap = ref.ncs[0].T                       # (H, B)
                mmap = np.asarray(res.map()[0], dtype=float)  # (H, B)
                out["snr"].append((
                    sc.snr_of_mean_ratio(fmap[h, b] / noise_mean(fmap, h)),
                    sc.snr_of_mean_ratio(mmap[h, b] / noise_mean(mmap, h))))
        out["pd"][cn0] = {c: hits[c] / TRIALS[cn0] for c in hits}
        out["agree"][cn0] = (agree, both)
    fa = {"model": 0, "float": 0}
    for k in range(NOISE_TRIALS):
        rng = np.random.default_rng(5000 + k)
        prn = int(rng.integers(1, 33))
        samples, _ = sc.composite(rng, None, 0.0, n_others=0)
        res = model_dwell(samples, prn, sc.qthr_of(samples))
        fa["model"] += bool(res.detected)
        fa["float"] += sc.float_reference(samples, prn).ratio() >= THR_FLOAT
    out["pfa"] = {c: fa[c] / NOISE_TRIALS for c in fa}
    out["seconds"] = time.monotonic() - t0
    return out


def test_detection_rates(campaign, capsys):
    failures = []
    for cn0 in CN0S:
        n = TRIALS[cn0]
        for chain, name, loss in (("model", "acq_pd", LOSS_MODEL_DB),
                                  ("float", "acq_float_pd", LOSS_FLOAT_DB)):
            target = sc.lower_bound(sc.theory_pd(cn0, loss, PFA_DESIGN), n)
            value = campaign["pd"][cn0][chain]
            figure(capsys, f"{name}_{cn0}dbhz", 100 * value, "%", ">=", 100 * target)
            if value < target:
                failures.append(f"{chain} at {cn0} dB-Hz: {100 * value:.1f} % detected, target "
                                f"{100 * target:.1f} % ({n} trials)")
        agree, both = campaign["agree"][cn0]
        say(capsys, f"acq sensitivity {cn0} dB-Hz: model and float peaks agree in {agree} of "
                    f"{both} jobs both detected")
        if cn0 >= 40 and agree != both:
            failures.append(f"{cn0} dB-Hz: the model's peak 0 is more than half a chip or one "
                            f"bin from the float search's best in {both - agree} of {both} jobs")
    say(capsys, f"acq sensitivity campaign: {campaign['seconds']:.0f} s")
    assert not failures, "; ".join(failures)


def test_false_alarm_rate(campaign, capsys):
    fails = []
    for chain, name in (("model", "acq_pfa"), ("float", "acq_float_pfa")):
        value = campaign["pfa"][chain]
        figure(capsys, name, 100 * value, "%", "<=", 100 * PFA_TARGET)
        if value > PFA_TARGET:
            fails.append(f"{chain}: {100 * value:.1f} % false alarms on {NOISE_TRIALS} "
                         f"noise-only jobs")
    assert not fails, "; ".join(fails)


def test_implementation_loss(campaign, capsys):
    snr = np.array(campaign["snr"])
    loss = 10 * math.log10(np.sum(snr[:, 0]) / np.sum(snr[:, 1]))
    figure(capsys, "acq_impl_loss", loss, "dB", "<=", IMPL_LOSS_TARGET_DB, digits=2)
    assert loss <= IMPL_LOSS_TARGET_DB, f"fixed-point chain loses {loss:.2f} dB"
    # The fixed-point chain cannot beat an exact search on the same samples by more than the
    # estimate's spread (a negative loss this large means the comparison is broken).
    assert loss > -0.3, f"fixed-point chain better than the float search by {-loss:.2f} dB"


# ---- Long dwell for the 30 dB-Hz point --------------------------------------------------------
def long_model_dwell(samples, prn, qthr):
    from acg_model import acq as macq
    desc = sc.descriptor(prn, LONG_THR_MODEL, qthr, ncoh=LONG_NCOH, ncnc=LONG_NCNC,
                         dopp_step=LONG_STEP)
    dwell = macq.dwell_from_descriptor(desc, CFG, 0)
    return macq.run_dwell(samples, dwell, CFG)


def long_samples() -> int:
    return sc.A * (LONG_NCOH * LONG_NCNC * sc.T + sc.T - 1) + 64


@pytest.fixture(scope="module", name="long_campaign")
def fixture_long_campaign():
    t0 = time.monotonic()
    hits = {"model": 0, "float": 0}
    for k in range(LONG_TRIALS):
        rng = np.random.default_rng(40000 + k)
        prn = int(rng.integers(1, 33))
        samples, truth = sc.composite(rng, prn, LONG_CN0, n_samples=long_samples(),
                                      dopp_range=LONG_DOPP)
        res = long_model_dwell(samples, prn, sc.qthr_of(samples))
        best = sc.float_reference(samples, prn, ncoh=LONG_NCOH, ncnc=LONG_NCNC,
                                  bins=LONG_BINS).best()
        p0 = res.peaks[0] if res.peaks else None
        if res.detected and sc.right_hypothesis(sc.hyp_phase(p0.h), p0.b, truth, LONG_BINS):
            hits["model"] += 1
        if best["ratio"] >= LONG_RATIO_FLOAT and \
                sc.right_hypothesis(best["code_phase"], best["bin"], truth, LONG_BINS):
            hits["float"] += 1
    fa = {"model": 0, "float": 0}
    tail = {"model": 0, "float": 0}
    ratio_model = sc.amplitude_sum_tail_ratio(LONG_NCNC, TAIL_P, "ambm")
    ratio_float = sc.amplitude_sum_tail_ratio(LONG_NCNC, TAIL_P, "exact")
    for k in range(LONG_NOISE_TRIALS):
        rng = np.random.default_rng(45000 + k)
        prn = int(rng.integers(1, 33))
        samples, _ = sc.composite(rng, None, 0.0, n_samples=long_samples(), n_others=0)
        res = long_model_dwell(samples, prn, sc.qthr_of(samples))
        ref = sc.float_reference(samples, prn, ncoh=LONG_NCOH, ncnc=LONG_NCNC, bins=LONG_BINS)
        fa["model"] += bool(res.detected)
        fa["float"] += ref.ratio() >= LONG_RATIO_FLOAT
        mmap = np.asarray(res.map()[0], dtype=float)
        fmap = np.asarray(ref.ncs[0], dtype=float)
        tail["model"] += int(np.sum(mmap > ratio_model * res.floor))
        tail["float"] += int(np.sum(fmap > ratio_float * fmap.mean()))
    return {"pd": {c: hits[c] / LONG_TRIALS for c in hits},
            "pfa": {c: fa[c] / LONG_NOISE_TRIALS for c in fa}, "tail": tail,
            "seconds": time.monotonic() - t0}


def test_long_dwell_detection(long_campaign, capsys):
    failures = []
    for chain, name, loss in (("model", "acq_pd", LONG_LOSS_MODEL_DB),
                              ("float", "acq_float_pd", LONG_LOSS_FLOAT_DB)):
        theory = sc.theory_pd(LONG_CN0, loss, PFA_DESIGN, k=LONG_NCNC, t_coh=LONG_T_COH,
                              bin_hz=LONG_BIN_HZ)
        target = sc.lower_bound(theory, LONG_TRIALS)
        value = long_campaign["pd"][chain]
        figure(capsys, f"{name}_{LONG_CN0}dbhz_80ms", 100 * value, "%", ">=", 100 * target)
        say(capsys, f"acq sensitivity 80 ms dwell, {chain}: textbook {100 * theory:.1f} % at "
                    f"a {loss:.2f} dB budget, threshold "
                    f"{LONG_THR_MODEL / 16 if chain == 'model' else LONG_RATIO_FLOAT:.4f}")
        if value < target:
            failures.append(f"{chain} at {LONG_CN0} dB-Hz, 80 ms: {100 * value:.1f} % "
                            f"detected, target {100 * target:.1f} % ({LONG_TRIALS} trials)")
    say(capsys, f"acq sensitivity 80 ms campaign: {long_campaign['seconds']:.0f} s")
    assert not failures, "; ".join(failures)


def test_long_dwell_false_alarms(long_campaign, capsys):
    failures = []
    expected = TAIL_P * CELLS * LONG_NOISE_TRIALS
    for chain, name in (("model", "acq_pfa_80ms"), ("float", "acq_float_pfa_80ms")):
        value = long_campaign["pfa"][chain]
        figure(capsys, name, 100 * value, "%", "<=", 100 * PFA_TARGET)
        if value > PFA_TARGET:
            failures.append(f"{chain}: {100 * value:.1f} % false alarms on "
                            f"{LONG_NOISE_TRIALS} noise-only 80 ms jobs")
        count = long_campaign["tail"][chain]
        say(capsys, f"acq sensitivity 80 ms noise, {chain}: {count} cells above the 10^-3 "
                    f"ratio, {expected:.0f} expected")
        if abs(count - expected) > TAIL_TOLERANCE * expected:
            failures.append(f"{chain}: {count} noise cells above the ratio of a 10^-3 "
                            f"per-cell probability, {expected:.0f} +- "
                            f"{100 * TAIL_TOLERANCE:.0f} % expected: the threshold's noise "
                            f"distribution does not hold")
    assert not failures, "; ".join(failures)
