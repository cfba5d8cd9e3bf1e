"""Acquisition sensitivity on the RTL (handset configuration): composite GPS L1 C/A signals at
45 and 35 dB-Hz (dv/env/acq/acq_sens.py: the target satellite, three others, data bits, noise,
5-bit band samples) through the unit with the sensitivity dwell (2x rate, 16 x 128 correlator
samples coherent, 10 non-coherent, eight 500 Hz bins, thr 2.0 times the floor). The unit's
peak 0 must lie within half a chip and one bin of the independent floating-point search's best
hypothesis on the same samples (acg_indep), every job must detect, and every record must equal
the reference model's (scoreboard).

Three signals per C/N0 share one band load: signal k occupies band samples k L .. (k+1) L - 1
(L a dwell rounded up to a whole word), the player releases one signal at a time, so that the
job of signal k finds its samples in the buffer and the next signal is written only after it.
At 45 dB-Hz the first three seeds are used; at 35 dB-Hz, where a 10 ms dwell detects only part
of the time, the first three seeds whose float search detects the satellite with a ratio of
at least RATIO_35 (a margin above its threshold, so that the reference's answer is clear)."""

import numpy as np
import pyuvm

from acg_model import acq_records as mrec

from env.acq import acq_sens as sc
from env.acq.acq_test_base import AcqTestBase

SEG = -(-sc.dwell_band_samples() // 8) * 8
PER_LOAD = 3
RATIO_35 = 2.3


def pick_signals(cn0: float, base_seed: int, min_ratio: float | None) -> list[dict]:
    out = []
    seed = base_seed
    while len(out) < PER_LOAD:
        rng = np.random.default_rng(seed)
        prn = int(rng.integers(1, 33))
        samples, truth = sc.composite(rng, prn, cn0, n_samples=SEG)
        ref = sc.float_reference(samples, prn)
        best = ref.best()
        clear = sc.right_hypothesis(best["code_phase"], best["bin"], truth)
        if min_ratio is None or (clear and best["ratio"] >= min_ratio):
            out.append(dict(seed=seed, prn=prn, samples=samples, truth=truth, best=best))
        seed += 1
        if seed > base_seed + 400:
            raise AssertionError(f"{cn0} dB-Hz: no {PER_LOAD} clear signals in 400 seeds")
    return out


@pyuvm.test()
class AcqSensTest(AcqTestBase):
    SEED = 4521
    WATCHDOG_CYCLES = 3_000_000

    async def run_body(self):
        assert self.cfg_name == "handset", "the sensitivity dwell is the handset configuration's"
        await self.enable_queue(log2_size=3)
        failures = []
        tag = 0x50
        for cn0, base, min_ratio in ((45, 45000, None), (35, 35000, RATIO_35)):
            sigs = pick_signals(cn0, base, min_ratio)
            band = np.concatenate([s["samples"] for s in sigs])
            self.player.stop_band(0)
            await self.load_band(0, band.real.astype(np.int64), band.imag.astype(np.int64),
                                 release=0, wait=False)
            for k, sig in enumerate(sigs):
                n0 = k * SEG
                self.player.release_samples(0, n0 + SEG)
                await self.player.wait_written(0, n0 + SEG)
                desc = sc.descriptor(sig["prn"], sc.THR_MODEL, sc.qthr_of(sig["samples"]),
                                     n0=n0, tag=tag)
                exp = (await self.submit([desc], note=f"{cn0} dB-Hz seed {sig['seed']}"))[0]
                await self.wait_jobs(limit_cycles=400_000)
                rtl = [r for r in self.monitor.records if r.is_job and r.tag == tag][-1]
                job = mrec.decode_job_done(rtl.beats)
                best = sig["best"]
                peak = job.peaks[0] if job.peaks else None
                model = exp.records[-1]
                mpeak = mrec.decode_job_done(model).peaks[0]
                text = (f"{cn0} dB-Hz seed {sig['seed']} PRN {sig['prn']}: float best h "
                        f"{best['hyp']} bin {best['bin']} ratio {best['ratio']:.2f}; model peak "
                        f"0 h {mpeak.h} bin {mpeak.b}; RTL status {job.status} detected "
                        f"{job.detected} peak 0 {(peak.h, peak.b) if peak else None}")
                self.logger.info(text)
                print(text, flush=True)
                if not job.detected:
                    failures.append(f"{text}: not detected")
                elif not sc.agrees(peak.h, peak.b, best["hyp"], best["bin"]):
                    failures.append(f"{text}: peak 0 more than half a chip or one bin from "
                                    "the float search's best")
                tag += 1
        await self.final_checks()
        assert not self.sb.errors, "; ".join(self.sb.errors[:4])
        assert not failures, "; ".join(failures)
