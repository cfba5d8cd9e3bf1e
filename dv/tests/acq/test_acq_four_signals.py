"""Acquisition of the four signals with their real codes (handset configuration): composite
signals on both bands (dv/env/acq/acq_four_scenario.py), band 0 at 4.092 Msps with four GPS
L1 C/A satellites (data bits) and two Galileo E1-B satellites (BOC(1,1), data symbols; the
memory code in system memory, code source 1), band 1 at 20.46 Msps with two GPS L5 I5
satellites (LFSR with the register-A short cycle, NH10) and two Galileo E5a-I satellites
(CS20), each at its own code phase, Doppler and C/N0 (46 to 50 dB-Hz), noise of 4 LSB,
stored as the band buffer's 5-bit components.

Ten jobs: every satellite searched alone (C/A at 2x over the whole code, E1-B at 4x over 512
of its 4,092 chips, L5 and E5a at 4x over 1,024 of their 10,230 chips in 200 us coherent
intervals, a fifth of a period), a job of four C/A codes of which two are absent from the
signal and one of two codes of which the first is absent. Checks:
(a) every map and job-done record bit for bit against the reference model (scoreboard);
(b) each job's peak 0 within one hypothesis and one bin of the hypothesis and bin that the
    target satellite's code phase and Doppler give by the unit page's hypothesis formula (the
    test's own computation from the signal parameters; the model's peak 0 is checked the
    same way, so that a disagreement names the side);
(c) in the several-code jobs, peak 0 names the code index of the satellite in the window."""

import pyuvm

from acg_model import acq_records as mrec

from env.acq import acq_four_scenario as sc
from env.acq.acq_test_base import AcqTestBase


def peak_text(peak) -> str:
    return f"(g {peak.g}, h {peak.h}, b {peak.b}, N {peak.amp})" if peak else "none"


@pyuvm.test()
class AcqFourSignalsTest(AcqTestBase):
    SEED = 4801
    WATCHDOG_CYCLES = 1_500_000

    async def run_body(self):
        sky, bands = await sc.load_scenario(self, self.SEED)
        await self.enable_queue(log2_size=4)
        jobs = sc.four_signal_jobs(sky)
        descs = [sc.make_descriptor(job, bands[job.target.band], sc.MCODE_ADDR, map_dump=1)
                 for job in jobs]
        exps = await self.submit(descs, note="four signals")
        await self.wait_jobs(limit_cycles=1_200_000)

        failures = []
        for job, exp in zip(jobs, exps):
            preds = sc.predict(job)
            want_g = sc.target_index(job)
            rtl = [r for r in self.monitor.records if r.is_job and r.tag == job.tag]
            rtl_job = mrec.decode_job_done(rtl[-1].beats) if rtl else None
            model_job = mrec.decode_job_done(exp.records[-1])
            name = (f"tag {job.tag:#x} {'+'.join(f'{s}{p}' for s, p in job.codes)} (target "
                    f"{job.target.system}{job.target.prn} at {job.target.cn0_dbhz} dB-Hz, "
                    f"{job.target.doppler_hz} Hz)")
            pred_text = ", ".join(f"g {p.g} h {p.h:.2f} b {p.b}" for p in preds)
            rtl_peak = rtl_job.peaks[0] if rtl_job and rtl_job.peaks else None
            model_peak = model_job.peaks[0] if model_job.peaks else None
            text = (f"{name}: predicted {pred_text}; model peak 0 {peak_text(model_peak)} "
                    f"floor {model_job.floor} status {model_job.status}; unit peak 0 "
                    f"{peak_text(rtl_peak)} status {rtl_job.status if rtl_job else None}")
            self.logger.info(text)
            print(text, flush=True)
            for side, peak in (("model", model_peak), ("unit", rtl_peak)):
                err = sc.check_peak(peak, preds, want_g)
                if err:
                    failures.append(f"{name}, {side}: {err}")
        await self.final_checks()
        assert not self.sb.errors, "; ".join(self.sb.errors[:4])
        assert self.sb.jobs_compared == len(jobs), \
            f"{self.sb.jobs_compared} jobs compared of {len(jobs)}"
        # Every job dumps its final map: B map records and the job-done record each.
        assert self.sb.records_compared == len(jobs) * (sc.B + 1), \
            f"{self.sb.records_compared} records compared, {len(jobs) * (sc.B + 1)} expected"
        assert not failures, "; ".join(failures)
