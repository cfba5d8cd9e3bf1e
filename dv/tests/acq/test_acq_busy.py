"""Acquisition, throughput: four jobs of 64 blocks each (16 blocks per coherent interval, four
intervals) at the three rates, one and several codes, published at once on samples already in
the buffer and with the map port free. The correlator forms S T products in every running
cycle, so the busy fraction ACQ_CYC_MAC / ACQ_CYC_JOB over the jobs must reach the unit page's
target of 90 %, printed as `FIGURE acq_busy_<configuration> <v> % target >=90` (the moonshot,
98 %, is logged); the records must equal the model's and the cycle registers the sums of the
records' cycle fields."""

import pyuvm

from env.acq import acq_regmap as rm
from env.acq import acq_stim as st
from env.acq.acq_test_base import AcqTestBase

BUSY_TARGET = 90.0


@pyuvm.test()
class AcqBusyTest(AcqTestBase):
    SEED = 5919

    async def run_body(self):
        rng = self.rng
        acq = self.acq
        band_len = 15_000 if self.cfg_name == "wearable" else 40_000
        codes, sats = await self.play_code_sats(band_len)
        await self.enable_queue(log2_size=3)
        blocks = 64
        rate_max = 0 if 4 * (blocks + 1) * acq.T <= band_len else 1
        plan = [(rate_max, 0), (1, acq.log2_gmax), (2, 0), (2, acq.log2_gmax)]
        descs = [st.random_desc(rng, acq, tag=0x80 + k, codes=codes, band_len=band_len,
                                rate=rate, groups=groups, ncoh=16, ncnc=blocks // 16,
                                dopp_hz=sats[0]["doppler_hz"])
                 for k, (rate, groups) in enumerate(plan)]
        await self.submit(descs, note="throughput")
        await self.wait_jobs(limit_cycles=400_000)
        await self.final_checks()
        cyc_job = await self.regs.read(rm.CYC_JOB)
        cyc_mac = await self.regs.read(rm.CYC_MAC)
        assert cyc_mac == len(descs) * blocks * acq.T, \
            f"ACQ_CYC_MAC {cyc_mac}: {len(descs)} jobs of {blocks} blocks of {acq.T} cycles"
        busy = 100.0 * cyc_mac / cyc_job
        self.logger.info(f"FIGURE acq_busy_{self.cfg_name} {busy:.1f} % target "
                         f">={BUSY_TARGET:.0f}")
        self.logger.info(f"busy fraction {busy:.1f} % against the moonshot of 98 %")
        assert busy >= BUSY_TARGET, f"busy fraction {busy:.1f} % ({cyc_mac} running cycles of " \
            f"{cyc_job} job cycles), target {BUSY_TARGET:.0f} %"
