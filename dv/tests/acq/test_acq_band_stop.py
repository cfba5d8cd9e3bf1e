"""Acquisition, band stop: a job reading the band when the band stops ends with status
BandStopped (no map record, no peak); a job dispatched while the band is stopped ends the same
way; after a band restart (write index back to 0, new samples) a job on the new samples gives
the model's records, and one that reads samples of the previous run ends BandStopped or reads
only new samples, as the model says for the restarted band."""

import pyuvm
from cocotb.triggers import ClockCycles

from acg_model import acq as macq

from env.acq import acq_stim as st
from env.acq.acq_test_base import AcqTestBase


@pyuvm.test()
class AcqBandStopTest(AcqTestBase):
    SEED = 5313

    async def run_body(self):
        rng = self.rng
        band_len = 14_000
        code = st.lfsr_code(rng, 100)
        sats = [dict(chips=st.code_chips(code), doppler_hz=800.0, amplitude=0.8)]
        await self.play_signal(sats, band_len, release=4_000)
        await self.enable_queue(log2_size=3)
        # A job that needs samples not yet written is reading when the band stops.
        job = st.random_desc(rng, self.acq, tag=1, codes=[code], band_len=band_len, rate=0,
                             ncoh=4, ncnc=3, start_idx=1_000)
        exp = self.predictor.expect(job, abort=(4_000, macq.DWELL_BAND_STOPPED),
                                    note="band stopped while reading", mac_known=False)
        assert exp.status == 7, f"the model gives status {exp.status} (BandStopped 7 expected)"
        self.sb.expect(exp)
        bursts = int(self.dut.acq_bursts_o.value)
        self.place(job)
        await self.publish()
        await self.wait_for("the job reading", lambda: int(self.dut.acq_bursts_o.value) > bursts,
                            50_000, step=2)
        await ClockCycles(self.dut.clk_o, 300)
        self.player.stop_band(0)
        await self.wait_jobs(limit_cycles=100_000)
        # Dispatched while the band is stopped.
        stopped = st.random_desc(rng, self.acq, tag=2, codes=[code], band_len=4_000, rate=1,
                                 start_idx=0)
        exp = self.predictor.expect(stopped, abort=(0, macq.DWELL_BAND_STOPPED),
                                    note="band not running", mac_known=False)
        self.sb.expect(exp)
        self.place(stopped)
        await self.publish()
        await self.wait_jobs(limit_cycles=100_000)
        # Restart with new samples.
        i2, q2 = st.band_signal(sats, band_len, self.cfg["sbuf_comp_bits"],
                                seed=rng.randrange(1 << 30))
        await self.load_band(0, i2, q2)
        fresh = st.random_desc(rng, self.acq, tag=3, codes=[code], band_len=band_len, rate=2)
        await self.submit([fresh], note="after the restart")
        await self.wait_jobs(limit_cycles=200_000)
        await self.final_checks()
