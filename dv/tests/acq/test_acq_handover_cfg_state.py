"""Acquisition, handover onto a channel that is in ChanCfgError before the handover: a legal
candidate (acquisition unit page, "Channel allocation": ChanIdle, ChanOverrun or
ChanCfgError). A START the scheduler stand-in accepts moves it to ChanStarting with the done
answer: the job ends HandedOver, not HoCfgError, although the channel was in ChanCfgError when
the command was chosen and sent. A START the stand-in answers done with the channel put in
ChanCfgError (its configuration illegal: template 3 has epoch_periods 0) ends HoCfgError with
the channel and the start index in the record and the handed-over bit 0, whether the channel's
state changed with the answer (from ChanIdle) or stayed ChanCfgError. Each job's record and
commands against the model with the channel states carried from job to job; the channel states
after each job as the stand-in must leave them; ACQ_LAST as the last record gives."""

import pyuvm
from cocotb.triggers import ClockCycles

import acg_model.params as mp

from env.acq import acq_regmap as rm
from env.acq.acq_ho_corner_base import HANDED_OVER, AcqHoCornerBase

HO_CFG_ERROR = 10


@pyuvm.test()
class AcqHandoverCfgStateTest(AcqHoCornerBase):
    SEED = 6223
    WATCHDOG_CYCLES = 300_000

    async def run_body(self):
        await self.setup_handover(pool=0b1111_1110)
        cases = [
            # (note, states before, refused, code, status, channel taken)
            ("ChanCfgError candidate accepted",
             {1: mp.CHAN_CFG_ERROR}, (), self.code, HANDED_OVER, 1),
            ("ChanCfgError candidate behind a refused one",
             {1: mp.CHAN_RUNNING, 2: mp.CHAN_OVERRUN, 3: mp.CHAN_CFG_ERROR}, (2,), self.code,
             HANDED_OVER, 3),
            ("ChanCfgError candidate, illegal START",
             {1: mp.CHAN_CFG_ERROR}, (), self.bad_code, HO_CFG_ERROR, 1),
            ("ChanIdle candidate, illegal START",
             {1: mp.CHAN_RUNNING, 2: mp.CHAN_RUNNING}, (), self.bad_code, HO_CFG_ERROR, 3),
            ("ChanCfgError candidates only, first accepted",
             {c: mp.CHAN_CFG_ERROR for c in range(1, 8)}, (1, 2), self.code, HANDED_OVER, 3),
        ]
        self.ho.set_delays(ready=5, answer=40, grant=30)
        for k, (note, states, refuse, code, status, chan) in enumerate(cases):
            tag = 0x40 + k
            self.ho.load_states(states)
            self.ho.set_refuse(list(refuse))
            # The stand-in finds the START illegal for the jobs whose model result says so.
            self.ho.set_cfg_error([chan] if status == HO_CFG_ERROR else [])
            await ClockCycles(self.dut.clk_o, 4)
            got_states = self.ho.read_states()
            want_states = [states.get(c, mp.CHAN_IDLE) for c in range(self.acq.num_channels)]
            assert got_states == want_states, \
                f"{note}: channel states {got_states} after the load, {want_states} loaded"
            chans = self.channels(states, refuse=refuse)
            result = self.expect_job(self.ho_desc(tag, 200 + 1_200 * (k % 8), code=code), chans,
                                     note=note, want_status=status, want_chan=chan)
            if status == HO_CFG_ERROR:
                jd = result.job_done
                assert jd.ho_chan == chan and not jd.handed_over and jd.ho_start != 0, \
                    f"{note}: the model's HoCfgError record has channel {jd.ho_chan}, handed " \
                    f"over {jd.handed_over}, start index {jd.ho_start}"
            grants = int(self.dut.ho_grant_count_o.value)
            await self.publish()
            await self.wait_jobs(limit_cycles=60_000)
            if status == HANDED_OVER:
                await self.wait_for("the first slot grant",
                                    lambda: int(self.dut.ho_grant_count_o.value) > grants,
                                    2_000, step=8)
            await ClockCycles(self.dut.clk_o, 50)
            assert int(self.dut.ho_grant_count_o.value) == grants + (status == HANDED_OVER), \
                f"{note}: {int(self.dut.ho_grant_count_o.value) - grants} first grants"
            rec = self.sb.job_records[tag][-1]
            want_chan_state = mp.CHAN_RUNNING if status == HANDED_OVER else mp.CHAN_CFG_ERROR
            state = self.ho.read_states()[chan]
            assert state == want_chan_state, \
                f"{note}: channel {chan} in state {state} after the job, {want_chan_state} " \
                f"expected"
            last = rm.last_fields(await self.regs.read(rm.LAST))
            assert last == {"tag": tag, "status": rec.status, "ho_chan": rec.ho_chan}, \
                f"{note}: ACQ_LAST {last}, the job-done record gives tag {tag}, status " \
                f"{rec.status}, channel {rec.ho_chan}"
        self.ho.set_cfg_error([])
        await self.final_checks()
