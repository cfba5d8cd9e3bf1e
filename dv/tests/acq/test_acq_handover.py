"""Acquisition, confirmation and handover: a strong satellite on a short LFSR code; jobs with
handover set detect it, run the confirmation dwell and hand the channel over with a
ChanCmdHandover command to the lowest free channel of ACQ_HO_POOL (a running channel and one
outside the pool are skipped). The command's configuration (band, code, length, LFSR, BOC,
the template's epoch periods, loop flag, secondary code, profile and tap spacing) and start
values (start index, code chip and fraction, carrier rate) must equal the model's, and so must
the job-done record (detected, confirmed, handed over, channel, confirmation peak and floor,
handover start index). A channel whose START finds an illegal configuration gives HoCfgError;
a job on an absent code ends Done without a command; a memory-code job hands over its slot.
ACQ_HO_LATENCY is bounded by the command and grant times and the target (one epoch plus 200
cycles)."""

import pyuvm

from acg_model import acq as macq
from acg_model.acq_desc import HoTemplate

import acg_model.params as mp

from env.acq import acq_regmap as rm
from env.acq import acq_stim as st
from env.acq.acq_test_base import MCODE_BASE, AcqTestBase


@pyuvm.test()
class AcqHandoverTest(AcqTestBase):
    SEED = 5414

    async def program_templates(self, templates) -> None:
        for t, tmpl in enumerate(templates):
            for k, word in enumerate(tmpl.regs()):
                await self.regs.write(rm.template(t, k), word)
        self.predictor.templates = list(templates)

    async def run_body(self):
        rng = self.rng
        # Two dwells of a handover job fit (the handset's H is 2,048 correlator samples).
        band_len = 14_000 if self.cfg_name == "wearable" else 30_000
        code = st.lfsr_code(rng, 127, templ=1)
        mcode = st.memory_code(rng, self.mem, MCODE_BASE, 127, templ=2, mcode_slot=3)
        other = st.lfsr_code(rng, 127)
        sats = [dict(chips=st.code_chips(code), doppler_hz=600.0, amplitude=1.5,
                     code_phase_chips=50.25),
                dict(chips=st.code_chips(mcode, self.mem), doppler_hz=-900.0, amplitude=1.5,
                     code_phase_chips=10.5)]
        await self.play_signal(sats, band_len)
        await self.enable_queue(log2_size=3)
        templates = [HoTemplate(),
                     HoTemplate(epoch_periods=3, loop_closed=1, profile=2, tap_spacing=1,
                                sec_len=10, sec_code=0x2B5),
                     HoTemplate(epoch_periods=1, profile=1, sec_len=0),
                     HoTemplate(epoch_periods=20)]
        await self.program_templates(templates)
        nc = self.acq.num_channels
        pool = 0b10110110 & ((1 << nc) - 1)
        await self.regs.write(rm.ho_pool(0), pool)
        assert self.ho.pool() == pool, f"pool bits {self.ho.pool():#x} after ACQ_HO_POOL = {pool:#x}"
        states = {1: mp.CHAN_RUNNING, 2: mp.CHAN_RUNNING, 4: mp.CHAN_OVERRUN}
        self.ho.load_states(states)
        self.ho.set_delays(ready=3, answer=4, grant=60)
        # One code period of hypotheses (one chip each at 1x): a single correlation peak.
        H = min(self.acq.H(0), 127)

        def ho_desc(tag, c, dopp):
            return st.random_desc(rng, self.acq, tag=tag, codes=[c], band_len=band_len, rate=0,
                                  handover=1, thr=64, phase_count=H, **self.ho_counts(0, 127),
                                  dopp_hz=dopp, dopp_step=st.carrier_word(500.0), start_idx=200)

        # Channel 4 (ChanOverrun) is the first candidate; then 5, 7.
        chans = macq.HandoverChannels(pool=pool, states=dict(states))
        exp = (await self.submit([ho_desc(1, code, 600.0)], note="handover", channels=chans))[0]
        assert exp.status == 2, f"the model gives status {exp.status} (HandedOver 2 expected)"
        await self.wait_jobs(limit_cycles=200_000)
        await self.check_latency()
        # The channel taken is now starting or running: the next job takes the next one.
        chans.states[exp.handover.chan] = mp.CHAN_RUNNING
        exp = (await self.submit([ho_desc(2, mcode, -900.0)], note="memory-code handover",
                                 channels=chans))[0]
        await self.wait_jobs(limit_cycles=200_000)
        if exp.handover is not None:
            chans.states[exp.handover.chan] = mp.CHAN_RUNNING
        # An illegal configuration at the START: a memory-code slot that is not loaded. The
        # stand-in puts the first free candidate in ChanCfgError, as the scheduler would.
        free = [c for c in range(nc) if (pool >> c) & 1 and
                chans.states.get(c, 0) in (0, 3, 4)]
        self.ho.set_cfg_error(free[:1])
        cfg_chans = macq.HandoverChannels(pool=pool, states=dict(chans.states),
                                          mcode_loaded=set())
        desc = ho_desc(3, mcode, -900.0)
        assert self.predictor.run(desc, channels=cfg_chans).status == 10, \
            "the model does not give HoCfgError for a handover to a memory-code slot not loaded"
        await self.submit([desc], note="configuration error", channels=cfg_chans)
        await self.wait_jobs(limit_cycles=200_000)
        state = self.ho.read_states()[free[0]]
        assert state == mp.CHAN_CFG_ERROR, f"channel {free[0]} in state {state}"
        self.ho.set_cfg_error([])
        chans.states[free[0]] = mp.CHAN_CFG_ERROR
        # No signal on the code: no detection, no command.
        answers = len(self.ho.items)
        await self.submit([ho_desc(4, other, 0.0)], note="absent code", channels=chans)
        await self.wait_jobs(limit_cycles=200_000)
        self.ho.poll()
        cmds = [it for it in self.ho.items[answers:] if it.kind == "A"]
        if self.sb.job_records[4][-1].detected == 0:
            assert not cmds, f"{cmds[0]} for a job that did not detect"
        await self.final_checks()

    async def check_latency(self) -> None:
        # The first grant may come after the job-done record.
        await self.wait_for("the first slot grant", lambda: any(
            it.kind == "G" for it in self.ho.items), 5_000, step=8)
        answers = [it for it in self.ho.items if it.kind == "A" and it.result == 0]
        grants = [it for it in self.ho.items if it.kind == "G"]
        assert answers and grants, "no handover command taken or no grant sent"
        latency = await self.regs.read(rm.HO_LATENCY)
        low = grants[-1].cycle - answers[-1].accept_cycle
        assert latency >= low, f"ACQ_HO_LATENCY {latency}: the command was taken {low} " \
            f"cycles before the grant"
        # One epoch of the handed-over channel (template 1: three periods of 127 chips at
        # 1.023 Mchip/s) in core cycles, plus 200.
        bound = int(3 * 127 / 1.023e6 * 409.2e6) + 200
        assert latency <= bound, f"ACQ_HO_LATENCY {latency} above one epoch plus 200 cycles " \
            f"({bound})"
        assert grants[-1].chan == answers[-1].chan
