"""Acquisition, job priorities: the first job runs long (200 blocks at 4x) so that the queue
fills: jobs 0 and 1 are published first (0 runs, 1 is dispatched for its code load), then seven
more jobs of random priorities (two of them equal). The queue holds four fetched descriptors
and dispatches the highest priority among them, the oldest among equal ones, each time the
job before starts; every other job runs at least 256 cycles, far longer than a descriptor
fetch, so the slot freed by a dispatch is refilled before the next one. The order of the
job-done records must follow that rule, each job's map records must come together just before
its job-done record, and every record must equal the model's."""

import pyuvm

from env.acq import acq_stim as st
from env.acq.acq_test_base import AcqTestBase

QUEUE_DEPTH = 4


def dispatch_order(prios: dict, fetched: list, later: list) -> list:
    """Tags in dispatch order: the queue holds `fetched` (oldest first); after each dispatch
    the oldest of `later` is fetched."""
    queue, later, order = list(fetched), list(later), []
    while queue:
        best = max(queue, key=lambda t: (prios[t], -queue.index(t)))
        queue.remove(best)
        order.append(best)
        if later:
            queue.append(later.pop(0))
    return order


@pyuvm.test()
class AcqPriorityTest(AcqTestBase):
    SEED = 4505

    async def run_body(self):
        rng = self.rng
        band_len = 14_000
        code = st.lfsr_code(rng, 127)
        sats = [dict(chips=st.code_chips(code), doppler_hz=300.0, amplitude=0.7)]
        await self.play_signal(sats, band_len)
        await self.enable_queue(log2_size=4)
        first = [self.long_job(code, tag=1, start_idx=100),
                 st.random_desc(rng, self.acq, tag=2, codes=[code], band_len=band_len,
                                ncoh=2, ncnc=2)]
        await self.submit(first, note="first")
        await self.wait_for("two descriptors fetched", lambda: len(self.memory.served) >= 2,
                            5_000, step=8)
        await self.wait_for("a job started", lambda: int(self.dut.acq_bursts_o.value) > 0,
                            5_000, step=8)
        prios = [5, 2, 7, 2, 6, 0, 7]
        later = []
        for k, prio in enumerate(prios):
            later.append(st.random_desc(rng, self.acq, tag=10 + k, codes=[code], prio=prio,
                                        band_len=band_len, ncoh=rng.randint(2, 4),
                                        ncnc=rng.randint(2, 3)))
        await self.submit(later, note="queued")
        await self.wait_jobs(limit_cycles=800_000)
        await self.final_checks()
        tags = [d.tag for d in later]
        want = [1, 2] + dispatch_order({d.tag: d.prio for d in later}, tags[:QUEUE_DEPTH],
                                       tags[QUEUE_DEPTH:])
        assert self.sb.job_order == want, \
            f"job-done records in the order of tags {self.sb.job_order}, the priority rule " \
            f"gives {want} (priorities {dict((d.tag, d.prio) for d in later)})"
        # Each job's map records directly precede its job-done record.
        seq = self.monitor.records
        start = 0
        for k, rec in enumerate(seq):
            if rec.is_job:
                others = [r for r in seq[start:k] if r.tag != rec.tag]
                assert not others, f"{others[0]} between the records of tag {rec.tag}"
                start = k + 1
