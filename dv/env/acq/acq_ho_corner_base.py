"""Base of the acquisition unit's handover corner-case tests: one strong satellite on a short
LFSR code on band 0, handover descriptors that detect and confirm it, the handover templates,
ACQ_HO_POOL, and expectations from the reference model whose channel side (pool, channel
states, channels the scheduler stand-in refuses) the test carries from job to job.

Template 0 is legal; template 3 has epoch_periods = 0, so that a START of its code finds the
configuration illegal (acquisition unit page, "Statuses", HoCfgError; scheduler page, START
checks)."""

from __future__ import annotations

from acg_model import acq as macq
from acg_model.acq_desc import REFUSED_STATUSES, HoTemplate

import acg_model.params as mp

from env.acq import acq_regmap as rm
from env.acq import acq_stim as st
from env.acq.acq_ho_item import HO_DONE
from env.acq.acq_test_base import AcqTestBase

CODE_LEN = 127
TEMPL_LEGAL = 0
TEMPL_ILLEGAL = 3
HANDED_OVER = 2


class AcqHoCornerBase(AcqTestBase):
    SAT_DOPPLER_HZ = 600.0
    SAT_PHASE_CHIPS = 50.25

    def connect_phase(self):
        super().connect_phase()
        # Under random initial state the unit's DMA request valid may be 1 before the first
        # reset reaches its flops; the memory agent would take that request and answer it
        # after the reset, a response the unit never asked for. The agent takes no request
        # until the first reset is over.
        self.max_outstanding = self.memory.max_outstanding
        self.memory.max_outstanding = 0

    async def reset_design(self, unit: bool = True, band: bool = True, hold: int = 8) -> None:
        await super().reset_design(unit=unit, band=band, hold=hold)
        self.memory.max_outstanding = self.max_outstanding

    async def setup_handover(self, pool: int) -> None:
        """Band signal, ring, templates and pool; makes self.code (template 0) and
        self.bad_code (the same chips under template 3)."""
        rng = self.rng
        self.band_len = 14_000 if self.cfg_name == "wearable" else 30_000
        self.code = st.lfsr_code(rng, CODE_LEN, templ=TEMPL_LEGAL)
        self.bad_code = st.lfsr_code(rng, CODE_LEN, templ=TEMPL_ILLEGAL)
        # The second code carries the same LFSR fields, so that the same satellite gives it a
        # confirmed detection.
        for name in ("lfsr_a_len", "lfsr_a_taps", "lfsr_a_init", "lfsr_a_short", "lfsr_b_len",
                     "lfsr_b_taps", "lfsr_b_init"):
            setattr(self.bad_code, name, getattr(self.code, name))
        sats = [dict(chips=st.code_chips(self.code), doppler_hz=self.SAT_DOPPLER_HZ,
                     amplitude=1.5, code_phase_chips=self.SAT_PHASE_CHIPS)]
        await self.play_signal(sats, self.band_len)
        await self.enable_queue(log2_size=4)
        templates = [HoTemplate(epoch_periods=2, profile=1), HoTemplate(epoch_periods=1),
                     HoTemplate(epoch_periods=1), HoTemplate(epoch_periods=0)]
        for t, tmpl in enumerate(templates):
            for k, word in enumerate(tmpl.regs()):
                await self.regs.write(rm.template(t, k), word)
        self.predictor.templates = list(templates)
        await self.set_pool(pool)

    async def set_pool(self, pool: int) -> None:
        nc = self.acq.num_channels
        self.pool = pool & ((1 << nc) - 1)
        await self.regs.write(rm.ho_pool(0), self.pool)
        assert self.ho.pool() == self.pool, \
            f"pool bits {self.ho.pool():#x} after ACQ_HO_POOL = {self.pool:#x}"

    def dwell_span2(self, desc) -> int:
        """Band samples of a detection and its confirmation: A (2 N T + T - 1)."""
        return desc.A * (2 * desc.N * self.acq.T + self.acq.T - 1)

    def ho_desc(self, tag: int, start_idx: int, code=None, **fields):
        """A handover job on the satellite, one code period of hypotheses at 1x."""
        code = self.code if code is None else code
        H = min(self.acq.H(0), CODE_LEN)
        fields.setdefault("thr", 64)
        desc = st.random_desc(self.rng, self.acq, tag=tag, codes=[code], band_len=self.band_len,
                              rate=0, handover=1, phase_count=H,
                              **self.ho_counts(0, CODE_LEN), dopp_hz=self.SAT_DOPPLER_HZ,
                              dopp_step=st.carrier_word(500.0), start_idx=start_idx, **fields)
        assert start_idx + self.dwell_span2(desc) <= self.band_len, \
            f"job {tag}: its dwells pass the {self.band_len} samples played"
        return desc

    def channels(self, states: dict, refuse=(), mcode_loaded=None) -> macq.HandoverChannels:
        return macq.HandoverChannels(pool=self.pool, states=dict(states), refuse=set(refuse),
                                     mcode_loaded=mcode_loaded)

    def expect_job(self, desc, chans: macq.HandoverChannels, note: str = "",
                   want_status: int | None = None, want_chan: int | None = None):
        """Place the descriptor at the host's head (published by publish()) and register the
        model's records of the job with the channel side `chans`; returns the model's
        JobResult (its .channels is the channel side after the job)."""
        self.place(desc)
        result = self.predictor.run(desc, channels=chans)
        if want_status is not None:
            assert int(result.status) == want_status, \
                f"tag {desc.tag}: the model gives status {int(result.status)}, the test needs " \
                f"{want_status} (stimulus)"
        if want_chan is not None:
            got = result.handover.chan if result.handover is not None else None
            assert got == want_chan, \
                f"tag {desc.tag}: the model hands over to channel {got}, the test needs " \
                f"{want_chan} (stimulus)"
        exp = self.predictor.from_result(result, desc, note=note, channels=chans)
        self.sb.expect(exp)
        if exp.status in REFUSED_STATUSES:
            self.refused_count += 1
        self.submitted.append((desc, exp))
        return result

    @staticmethod
    def after(result, running: bool = True) -> dict:
        """Channel states after a job, its started channel running once granted."""
        states = dict(result.channels.states)
        if running and result.handover is not None and int(result.status) == HANDED_OVER:
            states[result.handover.chan] = mp.CHAN_RUNNING
        return states

    def grants(self) -> list:
        self.ho.poll()
        return [it for it in self.ho.items if it.kind == "G"]

    def answers(self) -> list:
        self.ho.poll()
        return [it for it in self.ho.items if it.kind == "A"]

    def taken(self) -> list:
        return [it for it in self.answers() if it.result == HO_DONE]

    def job_done_records(self, tag: int) -> list:
        self.monitor.poll()
        return [r for r in self.monitor.records if r.is_job and r.tag == tag]

    def map_records(self, tag: int) -> list:
        self.monitor.poll()
        return [r for r in self.monitor.records if r.is_map and r.tag == tag]
