"""Acquisition job priorities on the composite signals of the four-signal scenario (handset
configuration, dv/env/acq/acq_four_scenario.py: GPS L1 C/A and Galileo E1-B on band 0, GPS L5
I5 and Galileo E5a-I on band 1, real codes, noise, 5-bit band samples).

Nine jobs over the four signals in the descriptor ring. The first two are published alone: the
first (E1-B, 128 blocks at 4x, about 16,000 correlator cycles, priority 7) runs and the second
(C/A, priority 3) is dispatched for its code load when the first starts. The seven others
(priorities 2, 6, 0, 6, 4, 7, 1) are published while the first runs, so the queue fetches four
of them long before the correlator frees and refills each dispatched entry during the next
job (every job is thousands of cycles, a descriptor fetch tens). Checks: the job-done records
come in the model's queue order (acg_model AcqQueue with the same ring and HEAD writes); the
model's order is the job-queue rule of the unit page, computed here from the priorities
(highest priority among the fetched descriptors, the oldest among equal ones); every record
equals the model's (scoreboard); each job's peak 0 lies at the hypothesis and bin its target's
code phase and Doppler give (as in the four-signal test)."""

import pyuvm
from cocotb.triggers import ClockCycles

from acg_model import acq as macq
from acg_model import acq_records as mrec

from env.acq import acq_four_scenario as sc
from env.acq.acq_mem_view import AcqMemView
from env.acq.acq_test_base import RING_BASE, AcqTestBase

LOG2_RING = 4
FIRST = 2


@pyuvm.test()
class AcqPrioritiesCompositeTest(AcqTestBase):
    SEED = 4811
    WATCHDOG_CYCLES = 1_500_000

    async def run_body(self):
        sky, bands = await sc.load_scenario(self, self.SEED)
        await self.enable_queue(log2_size=LOG2_RING)
        jobs = sc.priority_jobs(sky)
        descs = [sc.make_descriptor(job, bands[job.target.band], sc.MCODE_ADDR) for job in jobs]
        tag_of = {k: job.tag for k, job in enumerate(jobs)}

        exps = await self.submit(descs[:FIRST], note="first")
        await self.wait_for("the first job started", lambda: int(self.dut.acq_bursts_o.value) > 0,
                            20_000, step=8)
        # The second job is dispatched when the first starts; publish the rest after it.
        await self.wait_for("two descriptors fetched", lambda: len(self.memory.served) >= FIRST,
                            5_000, step=8)
        await ClockCycles(self.dut.clk_o, 400)
        exps += await self.submit(descs[FIRST:], note="queued")
        await self.wait_jobs(limit_cycles=1_200_000)

        queue = macq.run_queue(self.acq, RING_BASE, LOG2_RING, AcqMemView(self.mem),
                               [(0, FIRST), (FIRST, len(jobs))],
                               samples=self.player.band_samples())
        model_order = [tag_of[i] for i in queue.order]
        rule_order = [tag_of[i] for i in sc.priority_order([j.prio for j in jobs], FIRST)]
        prios = {job.tag: job.prio for job in jobs}
        text = (f"job-done order {[hex(t) for t in self.sb.job_order]}, model queue "
                f"{[hex(t) for t in model_order]}, priority rule {[hex(t) for t in rule_order]} "
                f"(priorities {prios})")
        self.logger.info(text)
        print(text, flush=True)

        failures = []
        if model_order != rule_order:
            failures.append(f"model queue order {model_order} differs from the priority rule "
                            f"{rule_order}")
        # The queue's records equal the per-job expectations the scoreboard used.
        by_tag = {res.tag: res for res in queue.results}
        for job, exp in zip(jobs, exps):
            if [list(r) for r in by_tag[job.tag].records] != [list(r) for r in exp.records]:
                failures.append(f"tag {job.tag:#x}: the model's queue run and its single-job "
                                "run give different records")
        for job in jobs:
            rtl = [r for r in self.monitor.records if r.is_job and r.tag == job.tag]
            peak = None
            if rtl:
                done = mrec.decode_job_done(rtl[-1].beats)
                peak = done.peaks[0] if done.peaks else None
            err = sc.check_peak(peak, sc.predict(job), sc.target_index(job))
            if err:
                failures.append(f"tag {job.tag:#x} ({job.target.system}{job.target.prn}), "
                                f"unit: {err}")
        await self.final_checks()
        assert not self.sb.errors, "; ".join(self.sb.errors[:4])
        assert self.sb.job_order == model_order, text
        assert not failures, "; ".join(failures)
