"""Acquisition, bit-exact maps of short LFSR codes: a composite band of three satellites with
random dual-LFSR codes of 32 to 255 chips (random code phase, Doppler and attenuation, noise,
quantized to the storage width) and jobs of one code over all the phases of the unit (groups
0) at each rate (1x, 2x, 4x), with random counts, phase count, map shift, thresholds, Doppler
grid and replica phase, map dump on. Every map record (header and final-map amplitudes) and
every job-done record (peak list, floor, detection) must equal the reference model's, bit for
bit; the cycle fields only where the model gives them."""

import pyuvm

from env.acq import acq_stim as st
from env.acq.acq_test_base import AcqTestBase


@pyuvm.test()
class AcqMapLfsrTest(AcqTestBase):
    SEED = 4101

    async def run_body(self):
        rng = self.rng
        wearable = self.cfg_name == "wearable"
        band_len = 12_000 if wearable else 40_000
        jobs_per_rate = 3 if wearable else 1
        codes = [st.lfsr_code(rng, rng.randint(32, 255)) for _ in range(3)]
        sats = [dict(chips=st.code_chips(c), code_phase_chips=rng.uniform(0, int(c.code_len)),
                     doppler_hz=rng.uniform(-1500, 1500), amplitude=rng.uniform(0.3, 0.9))
                for c in codes]
        await self.play_signal(sats, band_len)
        await self.enable_queue(log2_size=4)
        descs = []
        for k, rate in enumerate([0, 1, 2] * jobs_per_rate):
            if rng.random() < 0.7:
                sat = rng.randrange(len(sats))
                code, dopp = codes[sat], sats[sat]["doppler_hz"]
            else:
                code, dopp = st.lfsr_code(rng, rng.randint(32, 255)), 0.0
            descs.append(st.random_desc(rng, self.acq, tag=k + 1, codes=[code],
                                        band_len=band_len, rate=rate, dopp_hz=dopp))
        await self.submit(descs, note="one code")
        await self.wait_jobs(limit_cycles=600_000)
        await self.final_checks()
