"""Acquisition, bypass: jobs with the bypass flag dump every coherent interval as B complex map
records (sat_16 of C >> map_shift in I [15:0] and Q [31:16], header interval q and format 1),
with and without map dump, at each rate, one and two code groups, and end with status Done and
no peaks; the records must equal the reference model's, bit for bit, in order."""

import pyuvm

from env.acq import acq_stim as st
from env.acq.acq_test_base import AcqTestBase


@pyuvm.test()
class AcqBypassTest(AcqTestBase):
    SEED = 4404

    async def run_body(self):
        rng = self.rng
        band_len = 12_000
        codes = [st.lfsr_code(rng, rng.randint(32, 255)) for _ in range(2)]
        sats = [dict(chips=st.code_chips(c), doppler_hz=rng.uniform(-800, 800),
                     code_phase_chips=rng.uniform(0, int(c.code_len)), amplitude=0.8)
                for c in codes]
        await self.play_signal(sats, band_len)
        await self.enable_queue(log2_size=3)
        descs = []
        for k, rate in enumerate((0, 1, 2, 1)):
            groups = 1 if k == 3 else 0
            descs.append(st.random_desc(rng, self.acq, tag=0x60 + k, codes=codes, rate=rate,
                                        groups=groups, band_len=band_len, bypass=1,
                                        map_dump=k % 2, ncnc=rng.randint(1, 3),
                                        dopp_hz=sats[0]["doppler_hz"]))
        exps = await self.submit(descs, note="bypass")
        for exp in exps:
            assert exp.status == 0, f"the model gives status {exp.status} for a bypass job"
        await self.wait_jobs(limit_cycles=600_000)
        await self.final_checks()
