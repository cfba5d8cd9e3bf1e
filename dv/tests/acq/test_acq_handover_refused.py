"""Acquisition, handover refused and the race with a host release: the stand-in refuses the
first candidate (started since the choice), so the unit marks it tried and offers the next;
the host clears the pool bit of the channel the unit is offering while its command waits, and
the scheduler's check refuses it (the next candidate is taken); with every candidate refused
the job ends NoChannel. Each job's commands must go to the channels in the order of the rule
and the job-done records must equal the model's with the same refusals."""

import pyuvm
from cocotb.triggers import ClockCycles

from acg_model import acq as macq
from acg_model.acq_desc import HoTemplate

import acg_model.params as mp

from env.acq import acq_regmap as rm
from env.acq import acq_stim as st
from env.acq.acq_test_base import AcqTestBase


@pyuvm.test()
class AcqHandoverRefusedTest(AcqTestBase):
    SEED = 5515

    async def run_body(self):
        rng = self.rng
        # Two dwells of a handover job fit (the handset's H is 2,048 correlator samples).
        band_len = 14_000 if self.cfg_name == "wearable" else 30_000
        code = st.lfsr_code(rng, 127)
        sats = [dict(chips=st.code_chips(code), doppler_hz=-300.0, amplitude=1.5,
                     code_phase_chips=77.0)]
        await self.play_signal(sats, band_len)
        await self.enable_queue(log2_size=3)
        nc = self.acq.num_channels
        pool = 0b01101101 & ((1 << nc) - 1)     # channels 0, 2, 3, 5, 6
        await self.regs.write(rm.ho_pool(0), pool)
        template = HoTemplate(epoch_periods=1)
        for k, word in enumerate(template.regs()):
            await self.regs.write(rm.template(0, k), word)
        self.predictor.templates = [template] + [HoTemplate.from_regs([0] * 5)] * 3
        # One code period of hypotheses (one chip each at 1x): a single correlation peak.
        H = min(self.acq.H(0), 127)

        def ho_desc(tag):
            return st.random_desc(rng, self.acq, tag=tag, codes=[code], band_len=band_len,
                                  rate=0, handover=1, thr=64, phase_count=H,
                                  **self.ho_counts(0, 127),
                                  dopp_hz=-300.0, dopp_step=st.carrier_word(500.0),
                                  start_idx=300)

        # 1. The stand-in refuses channels 0 and 2: the unit must go on to 3.
        self.ho.set_refuse([0, 2])
        chans = macq.HandoverChannels(pool=pool, states={}, refuse={0, 2})
        exp = self.queue_job(ho_desc(1), note="refused twice", channels=chans)
        assert exp.status == 2 and exp.handover.chan == 3, \
            f"the model gives status {exp.status}, channel " \
            f"{exp.handover.chan if exp.handover else None} (HandedOver to 3 expected)"
        await self.publish()
        await self.wait_jobs(limit_cycles=200_000)
        self.ho.set_refuse([])
        # 2. Race: the host clears the pool bit of the offered channel while the command
        # waits for its check.
        states = {3: mp.CHAN_RUNNING}
        self.ho.load_states(states)
        self.ho.set_delays(ready=0, answer=200, grant=20)
        offered = 0
        pool2 = pool & ~(1 << offered)
        chans = macq.HandoverChannels(pool=pool, states=dict(states), refuse={offered})
        exp = self.queue_job(ho_desc(2), note="pool bit cleared in the race", channels=chans)
        cmds = int(self.dut.ho_cmd_count_o.value)
        await self.publish()
        await self.wait_for("a handover command taken",
                            lambda: int(self.dut.ho_cmd_count_o.value) > cmds, 200_000, step=2)
        await self.regs.write(rm.ho_pool(0), pool2)
        await self.wait_jobs(limit_cycles=200_000)
        first = [it for it in self.ho.items if it.kind == "A"][-2]
        assert first.chan == offered and first.result == 1, \
            f"{first}: the channel whose pool bit the host cleared must be refused"
        # 3. Every candidate refused: NoChannel.
        assert exp.handover is not None
        states[exp.handover.chan] = mp.CHAN_RUNNING
        self.ho.set_delays(ready=0, answer=2, grant=20)
        free = [c for c in range(nc) if (pool2 >> c) & 1 and c not in states]
        self.ho.set_refuse(free)
        chans = macq.HandoverChannels(pool=pool2, states=dict(states), refuse=set(free))
        exp = self.queue_job(ho_desc(3), note="no channel", channels=chans)
        assert exp.status == 4, f"the model gives status {exp.status} (NoChannel 4 expected)"
        await self.publish()
        await self.wait_jobs(limit_cycles=200_000)
        await ClockCycles(self.dut.clk_o, 100)
        await self.final_checks()
