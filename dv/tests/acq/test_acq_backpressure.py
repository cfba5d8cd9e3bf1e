"""Acquisition, back-pressure on every channel: the map sink holds ready low in 70 % of the
cycles, the memory agent back-pressures read requests (60 %) and answers after 20 to 80 cycles
with gaps between beats (50 %), the handover stand-in takes commands 40 cycles late, and the
band's writer delivers one word every 6 cycles while the jobs run, so that jobs wait for their
samples. Normal, bypass, memory-code and handover jobs: every record must equal the model's, in
spite of the stalls, and the sink must have stalled the map port."""

import pyuvm

from acg_model import acq as macq
from acg_model.acq_desc import HoTemplate

from env.acq import acq_regmap as rm
from env.acq import acq_stim as st
from env.acq.acq_test_base import MCODE_BASE, AcqTestBase


@pyuvm.test()
class AcqBackpressureTest(AcqTestBase):
    SEED = 5010

    async def run_body(self):
        rng = self.rng
        # Two dwells of a handover job fit (the handset's H is 2,048 correlator samples).
        band_len = 14_000 if self.cfg_name == "wearable" else 30_000
        code = st.lfsr_code(rng, 127)
        mcode = st.memory_code(rng, self.mem, MCODE_BASE, 200)
        sats = [dict(chips=st.code_chips(code), doppler_hz=250.0, amplitude=1.2,
                     code_phase_chips=40.0),
                dict(chips=st.code_chips(mcode, self.mem), doppler_hz=-600.0, amplitude=0.6)]
        i, q = st.band_signal(sats, band_len, self.cfg["sbuf_comp_bits"],
                              seed=rng.randrange(1 << 30))
        self.sink.set_stall(70)
        mem = self.memory
        mem.lat_min, mem.lat_max, mem.req_stall, mem.rsp_gap = 20, 80, 0.6, 0.5
        self.ho.set_delays(ready=40, answer=5, grant=30)
        await self.load_band(0, i, q, release=2_000)
        await self.enable_queue(log2_size=3)
        template = HoTemplate(epoch_periods=2, profile=1, tap_spacing=1)
        for k, word in enumerate(template.regs()):
            await self.regs.write(rm.template(0, k), word)
        self.predictor.templates = [template] + [HoTemplate.from_regs([0] * 5)] * 3
        await self.regs.write(rm.ho_pool(0), 0b0110)
        self.predictor.channels = macq.HandoverChannels(pool=0b0110, states={})
        descs = [
            st.random_desc(rng, self.acq, tag=1, codes=[code], band_len=band_len, rate=0),
            st.random_desc(rng, self.acq, tag=2, codes=[code], band_len=band_len, rate=1,
                           bypass=1, ncnc=2),
            st.random_desc(rng, self.acq, tag=3, codes=[mcode], band_len=band_len, rate=2),
            st.random_desc(rng, self.acq, tag=4, codes=[code], band_len=band_len, rate=0,
                           handover=1, thr=48, phase_count=min(self.acq.H(0), 127),
                           **self.ho_counts(0, 127),
                           dopp_hz=250.0),
            st.random_desc(rng, self.acq, tag=5, codes=[code, mcode], groups=1,
                           band_len=band_len, rate=1),
        ]
        for d in descs:
            d.start_idx = min(d.start_idx, 8_000)
        await self.submit(descs, note="back-pressure")
        self.player.set_period(0, 6)
        self.player.release(0, band_len // 8)
        await self.wait_jobs(limit_cycles=1_500_000)
        await self.final_checks()
        assert self.sink.stalls() > 100, f"the map port stalled only {self.sink.stalls()} cycles"
