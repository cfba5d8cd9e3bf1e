"""Acquisition, start index behind the writer (start mode 1): with the band's writer held at a
known write index W, a job with offset o starts at n0 = W - o (the n0 of its map headers and
job-done record, and every value, as the model gives for that n0); an offset beyond W ends
with status StartInvalid. Then the writer runs on at one word per cycle while mode-0 and
mode-1 jobs are queued: a mode-1 job's n0 must lie between the write indices at its
publication and at its job-done record less the offset, and its records must equal the
model's for the n0 it reports."""

import pyuvm

from acg_model import acq_records as mrec
from acg_model.acq_desc import START_BEHIND

from env.acq import acq_stim as st
from env.acq.acq_expect import AcqExpect
from env.acq.acq_test_base import AcqTestBase


@pyuvm.test()
class AcqStartBehindTest(AcqTestBase):
    SEED = 4707

    async def run_body(self):
        rng = self.rng
        band_len = 16_000
        held = 8_000
        code = st.lfsr_code(rng, 200)
        sats = [dict(chips=st.code_chips(code), doppler_hz=-400.0, amplitude=0.8,
                     code_phase_chips=33.3)]
        await self.play_signal(sats, band_len, release=held)
        await self.enable_queue(log2_size=3)
        W = self.player.wr_idx(0)
        assert W == held, f"write index {W}, {held} samples released"
        descs = []
        for k, rate in enumerate((0, 1, 2)):
            d = st.random_desc(rng, self.acq, tag=0x70 + k, codes=[code], band_len=band_len,
                               rate=rate, start_mode=START_BEHIND)
            d.start_idx = st.dwell_span(self.acq, d) + rng.randrange(0, 3000)
            descs.append(d)
        invalid = st.random_desc(rng, self.acq, tag=0x7F, codes=[code], band_len=band_len,
                                 start_mode=START_BEHIND, start_idx=W + 8)
        descs.append(invalid)
        exps = await self.submit(descs, note="start behind", wr_idx=W)
        assert exps[-1].status == 8, f"the model gives status {exps[-1].status} for an offset " \
            f"beyond the write index (StartInvalid 8 expected)"
        await self.wait_jobs(limit_cycles=400_000)
        for d in descs[:-1]:
            job = self.sb.job_records[d.tag][-1]
            assert job.n0 == W - d.start_idx, f"tag {d.tag}: n0 {job.n0}, W - offset = " \
                f"{W - d.start_idx}"
        # The writer runs: the n0 of a mode-1 job is the write index at its dispatch.
        self.player.release(0, band_len // 8)
        w_pub = self.player.wr_idx(0)
        d = st.random_desc(rng, self.acq, tag=0x78, codes=[code], band_len=band_len, rate=1,
                           start_mode=START_BEHIND, ncoh=2, ncnc=2)
        d.start_idx = st.dwell_span(self.acq, d) + 2000
        w_done = band_len

        def resolve(got, d=d, w_pub=w_pub, w_done=w_done):
            n0 = mrec.decode_job_done(got[-1].beats).n0
            assert w_pub - d.start_idx <= n0 <= w_done - d.start_idx, \
                f"n0 {n0} outside [{w_pub - d.start_idx}, {w_done - d.start_idx}]"
            return self.predictor.expect(d, wr_idx=n0 + d.start_idx,
                                         note="start behind the running writer")

        self.place(d)
        self.sb.expect(AcqExpect(tag=d.tag, records=[], masks=[], status=0, resolve=resolve))
        await self.publish()
        await self.wait_jobs(limit_cycles=200_000)
        await self.final_checks()
