"""Proves that the acquisition scoreboard fires: one job runs normally, and the scoreboard
compares the design's job-done record with a copy of the model's in which peak 0's amplitude is
one higher. The scoreboard must report "tag N (planted): job-done record: peak 0 expected ..."
(the runner checks the message) and the test fails as expected."""

import pyuvm

from acg_model import acq_records as mrec

from env.acq import acq_stim as st
from env.acq.acq_test_base import AcqTestBase


def plant(tag, records):
    job = mrec.decode_job_done(records[-1])
    job.peaks[0].amp += 1
    return records[:-1] + [job.beats()]


@pyuvm.test(expect_fail=True)
class AcqSbFiresTest(AcqTestBase):
    SEED = 5616

    async def run_body(self):
        rng = self.rng
        band_len = 8_000
        code = st.lfsr_code(rng, 64)
        sats = [dict(chips=st.code_chips(code), doppler_hz=0.0, amplitude=1.0)]
        await self.play_signal(sats, band_len)
        await self.enable_queue(log2_size=2)
        desc = st.random_desc(rng, self.acq, tag=9, codes=[code], band_len=band_len, rate=1,
                              map_dump=0)
        exp = await self.submit([desc], note="planted")
        assert mrec.decode_job_done(exp[0].records[-1]).peaks, "the model gives no peak"
        self.sb.plant = plant
        await self.wait_jobs(limit_cycles=100_000)
        await self.final_checks()
