"""Acquisition, several codes at once: the sections split into G = 2^groups code groups (up to
gc_codes_max), each group its own random short LFSR code or memory code, on a composite band
whose satellites carry those codes (noise, quantized), at each rate. Maps, peak lists (code,
hypothesis, bin, amplitude) and floors bit-exact against the reference model; also jobs with
fewer groups than the configuration allows."""

import pyuvm

from env.acq import acq_stim as st
from env.acq.acq_test_base import MCODE_BASE, AcqTestBase


@pyuvm.test()
class AcqCodesTest(AcqTestBase):
    SEED = 4202

    async def run_body(self):
        rng = self.rng
        wearable = self.cfg_name == "wearable"
        band_len = 12_000 if wearable else 40_000
        gmax_log2 = self.acq.log2_gmax
        ncodes = 1 << gmax_log2
        codes = []
        for g in range(ncodes + 1):
            length = rng.randint(32, min(255, self.acq.K >> gmax_log2))
            if g % 2:
                codes.append(st.memory_code(rng, self.mem, MCODE_BASE + 0x400 * g, length))
            else:
                codes.append(st.lfsr_code(rng, length))
        sats = [dict(chips=st.code_chips(c, self.mem), doppler_hz=rng.uniform(-1200, 1200),
                     code_phase_chips=rng.uniform(0, int(c.code_len)),
                     amplitude=rng.uniform(0.3, 0.8)) for c in codes[:ncodes]]
        await self.play_signal(sats, band_len)
        await self.enable_queue(log2_size=4)
        plan = [(gmax_log2, rate) for rate in (0, 1, 2)]
        plan += [(groups, rng.randrange(3)) for groups in range(1, gmax_log2)]
        if wearable:
            plan += [(gmax_log2, rng.randrange(3)) for _ in range(3)]
        descs = []
        for k, (groups, rate) in enumerate(plan):
            chosen = rng.sample(codes, 1 << groups)
            descs.append(st.random_desc(rng, self.acq, tag=0x20 + k, codes=chosen,
                                        band_len=band_len, rate=rate, groups=groups,
                                        dopp_hz=sats[0]["doppler_hz"]))
        await self.submit(descs, note="several codes")
        await self.wait_jobs(limit_cycles=800_000)
        await self.final_checks()
