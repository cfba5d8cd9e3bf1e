"""The reference model on the four-signal acquisition scenario of the unit tests
(dv/env/acq/acq_four_scenario.py: GPS L1 C/A and Galileo E1-B on band 0, GPS L5 I5 and
Galileo E5a-I on band 1, real codes, noise, 5-bit band samples): every job's peak 0 lies
within one hypothesis and one bin of the position that the target's code phase and Doppler
give by the hypothesis formula, the several-code jobs name the target's code, and the model's
job queue runs the priority test's ring in the order of the job-queue rule. This is the model
side of test_acq_four_signals and test_acq_priorities_composite, on the same seeds."""

import sys
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[2]))

from acg_model import acq as macq  # noqa: E402
from acg_model.acq_desc import encode_descriptor  # noqa: E402
from acg_model.acq_records import Peak  # noqa: E402

from env.acq import acq_four_scenario as sc  # noqa: E402

CFG = macq.acq_cfg("handset")
RING_BASE = 0x3C_A501_0000
SEED_FOUR = 4801        # the unit tests' SEED
SEED_PRIO = 4811


def scenario(seed):
    sky = sc.satellites()
    bands = {b: sc.band_samples(sky, b, sc.BAND_LEN[b], seed=seed + b) for b in (0, 1)}
    mem = macq.SparseMemory()
    for addr, image in sc.mcode_images().items():
        mem.write(addr, image)
    return sky, bands, mem


@pytest.mark.parametrize("seed", [SEED_FOUR, 1, 2])
def test_four_signal_peaks(seed):
    sky, bands, mem = scenario(seed)
    errors = []
    for job in sc.four_signal_jobs(sky):
        desc = sc.make_descriptor(job, bands[job.target.band], sc.MCODE_ADDR, map_dump=1)
        assert macq.check_descriptor(desc, CFG) is None, macq.descriptor_errors(desc, CFG)
        res = macq.run_job(bands, desc, CFG, mem=mem)
        assert res.status == macq.AcqStatus.DETECTED, f"tag {job.tag:#x}: {res.status!r}"
        peak = res.detection.peaks[0]
        err = sc.check_peak(peak, sc.predict(job), sc.target_index(job))
        if err:
            errors.append(f"tag {job.tag:#x}: {err}")
    assert not errors, errors


def test_band0_bins_exact_without_data():
    """Without data bits, the band-0 jobs (1 ms coherent, 500 Hz bins) put peak 0 in the bin
    nearest to the Doppler, not only within one bin of it: a sign or scale error of the
    carrier words of half a bin would show here."""
    sky = sc.satellites()
    _, _, mem = scenario(SEED_FOUR)
    errors = []
    for seed in (SEED_FOUR, 7):
        bands = {0: sc.band_samples(sky, 0, sc.BAND_LEN[0], seed=seed, data=False)}
        for job in [j for j in sc.four_signal_jobs(sky) if j.target.band == 0]:
            desc = sc.make_descriptor(job, bands[0], sc.MCODE_ADDR)
            peak = macq.run_job(bands, desc, CFG, mem=mem).detection.peaks[0]
            pred = [p for p in sc.predict(job) if p.g == sc.target_index(job)][0]
            if sc.check_peak(peak, [pred], pred.g) is not None or peak.b != pred.b:
                errors.append(f"seed {seed} tag {job.tag:#x}: peak {peak}, predicted h "
                              f"{pred.h:.2f} b {pred.b}")
    assert not errors, errors


def test_priority_queue_order():
    sky, bands, mem = scenario(SEED_PRIO)
    jobs = sc.priority_jobs(sky)
    for k, job in enumerate(jobs):
        desc = sc.make_descriptor(job, bands[job.target.band], sc.MCODE_ADDR)
        mem.write(RING_BASE + k * 128, encode_descriptor(desc))
    queue = macq.run_queue(CFG, RING_BASE, 4, mem, [(0, 2), (2, len(jobs))], samples=bands)
    assert queue.order == sc.priority_order([j.prio for j in jobs], 2)
    assert queue.order != sorted(queue.order), "the priorities must change the order"
    by_tag = {res.tag: res for res in queue.results}
    for job in jobs:
        peak = by_tag[job.tag].detection.peaks[0]
        assert sc.check_peak(peak, sc.predict(job), sc.target_index(job)) is None


def test_peak_check_fires():
    """The position check rejects a peak two hypotheses or two bins away, or on another code,
    and takes the hypotheses within one of the prediction (also across the period wrap)."""
    sky, bands, _ = scenario(SEED_FOUR)
    job = [j for j in sc.four_signal_jobs(sky) if len(j.codes) == 4][0]
    sc.make_descriptor(job, bands[0], sc.MCODE_ADDR)
    pred = [p for p in sc.predict(job) if p.g == sc.target_index(job)][0]
    h0 = round(pred.h)
    g0 = pred.g
    assert sc.check_peak(Peak(g0, h0, pred.b, 1), [pred], g0) is None
    assert sc.check_peak(Peak(g0, h0 + 1, pred.b - 1, 1), [pred], g0) is None
    assert sc.check_peak(Peak(g0, h0 + 2, pred.b, 1), [pred], g0) is not None
    assert sc.check_peak(Peak(g0, h0, pred.b + 2, 1), [pred], g0) is not None
    assert sc.check_peak(Peak(g0 + 1, h0, pred.b, 1), [pred], g0) is not None
    assert sc.check_peak(None, [pred], g0) is not None
    wrapped = sc.Prediction(g=0, h=0.4, period=2046.0, b=3, sat=pred.sat)
    assert sc.check_peak(Peak(0, 2046, 3, 1), [wrapped], 0) is None
    assert sc.check_peak(Peak(0, 2047, 3, 1), [wrapped], 0) is None
    assert sc.check_peak(Peak(0, 2045, 3, 1), [wrapped], 0) is not None
