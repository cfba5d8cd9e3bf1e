"""Acquisition, confirmation outcomes other than a handover: on a band where the satellite is
present only in the detection dwell's samples, the confirmation does not detect (NotConfirmed);
with a 255-chip code and a dwell of 256 correlator samples, jobs whose confirmation replica
has no period start in H <= m < N T end NoBoundary. The descriptors are drawn at random and
kept when the model gives the wanted status (the stimulus is chosen with the model; the
unit's records are then compared with the model's like any other). No handover command may
be sent for these jobs; the job-done record (detected, confirmed, confirmation peak and floor)
must equal the model's."""

import numpy as np
import pyuvm

from acg_model import acq as macq
from acg_model.acq_desc import AcqStatus, HoTemplate

from env.acq import acq_regmap as rm
from env.acq import acq_stim as st
from env.acq.acq_test_base import AcqTestBase


@pyuvm.test()
class AcqHoStatusTest(AcqTestBase):
    SEED = 5717

    async def run_body(self):
        rng = self.rng
        acq = self.acq
        band_len = 14_000
        code = st.lfsr_code(rng, 255)
        sats = [dict(chips=st.code_chips(code), doppler_hz=300.0, amplitude=1.5,
                     code_phase_chips=20.0)]
        cb = self.cfg["sbuf_comp_bits"]
        i, q = st.band_signal(sats, band_len, cb, seed=rng.randrange(1 << 30))
        i0, q0 = st.band_signal([], band_len, cb, seed=rng.randrange(1 << 30))
        # The satellite stops at sample 5,000: jobs starting at 200 detect it and their
        # confirmation dwell (from n1 = 200 + A N T) sees noise only from there.
        cut = 5_000
        i = np.concatenate([i[:cut], i0[cut:]])
        q = np.concatenate([q[:cut], q0[cut:]])
        await self.load_band(0, i, q)
        await self.enable_queue(log2_size=3)
        template = HoTemplate(epoch_periods=1)
        for k, word in enumerate(template.regs()):
            await self.regs.write(rm.template(0, k), word)
        self.predictor.templates = [template] * 4
        for t in range(1, 4):
            for k, word in enumerate(template.regs()):
                await self.regs.write(rm.template(t, k), word)
        await self.regs.write(rm.ho_pool(0), 0xFF)
        chans = macq.HandoverChannels(pool=0xFF, states={})
        self.predictor.channels = chans
        wanted = {AcqStatus.NOT_CONFIRMED: 2, AcqStatus.NO_BOUNDARY: 2}
        found = []
        for _ in range(400):
            if all(v == 0 for v in wanted.values()):
                break
            ncoh = 2
            d = st.random_desc(rng, acq, tag=0x30 + len(found), codes=[code], band_len=band_len,
                               rate=0, handover=1, ncoh=ncoh, ncnc=2, thr=64,
                               phase_count=acq.H(0), dopp_hz=300.0,
                               dopp_step=st.carrier_word(500.0),
                               start_idx=rng.choice((200, 1200)))
            status = self.predictor.run(d).status
            if wanted.get(status, 0) > 0:
                wanted[status] -= 1
                found.append(d)
        assert all(v == 0 for v in wanted.values()), \
            f"no descriptor found for the statuses still wanted: {wanted}"
        await self.submit(found, note="confirmation outcome")
        await self.wait_jobs(limit_cycles=400_000)
        await self.final_checks()
        self.ho.poll()
        cmds = [it for it in self.ho.items if it.kind == "A"]
        assert not cmds, f"{cmds[0]}: a handover command for a job that was not confirmed"
