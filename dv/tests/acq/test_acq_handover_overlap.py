"""Acquisition, overlapping handovers: back-to-back handover jobs on a satellite that every job
detects and confirms, with the scheduler stand-in slow to take a command (ready held low for
hundreds to thousands of cycles) and slow to answer and to grant, so that a later job is
confirmed and asks for its handover while the earlier job's command is still waiting. The unit
has at most one command outstanding (acquisition unit page, "Channel allocation"; interfaces
page, acg_acq): the later job's command follows the earlier one's answer, and its candidate is
chosen from the channel states after it. Three jobs without refusals, then two jobs whose
first two candidates the stand-in refuses, so that each job goes on to its next candidate.

Checks: every job completes within a cycle budget derived from the stand-in's delays (a hang
fails at the budget, not at a wall-clock limit), its job-done record (status, handover channel,
start index, confirmation) and its commands equal the model's with the channel states carried
from job to job, each job's record comes once and one job-done event per record, and the
stimulus did overlap: each later job's detection map was out before the earlier job's command
was taken. After each round ACQ_HO_LATENCY counts from the last job's confirmation, not from an
earlier job's, to its channel's first grant (bounds from the observed map and command cycles)."""

import pyuvm
from cocotb.triggers import ClockCycles

import acg_model.params as mp

from env.acq import acq_regmap as rm
from env.acq.acq_ho_corner_base import HANDED_OVER, AcqHoCornerBase


@pyuvm.test()
class AcqHandoverOverlapTest(AcqHoCornerBase):
    SEED = 6121
    WATCHDOG_CYCLES = 400_000

    async def run_body(self):
        await self.setup_handover(pool=0xFF)
        self.ho.load_states({})
        await ClockCycles(self.dut.clk_o, 4)
        # 1. Three jobs, no refusal: channels 0, 1, 2 in turn.
        await self.overlap_round(tags=(1, 2, 3), starts=(200, 3_700, 7_200), states={},
                                 refuse=(), delays=dict(ready=2_500, answer=300, grant=400),
                                 chans=(0, 1, 2))
        # 2. Two jobs, channels 3 and 4 refused for both: the first job takes 5, the second
        # tries 3 and 4 again (not yet tried for that job) and takes 6.
        states = {c: mp.CHAN_RUNNING for c in range(3)}  # taken in round 1
        await self.overlap_round(tags=(4, 5), starts=(1_000, 4_500), states=states,
                                 refuse=(3, 4), delays=dict(ready=900, answer=600, grant=300),
                                 chans=(5, 6))
        await ClockCycles(self.dut.clk_o, 2_000)
        for tag in range(1, 6):
            recs = self.job_done_records(tag)
            assert len(recs) == 1, f"tag {tag}: {len(recs)} job-done records (one expected)"
        await self.final_checks()

    async def overlap_round(self, tags, starts, states, refuse, delays, chans) -> None:
        self.ho.load_states(states)
        self.ho.set_refuse(list(refuse))
        self.ho.set_delays(**delays)
        await ClockCycles(self.dut.clk_o, 4)
        answers0 = len(self.answers())
        chan_side = self.channels(states, refuse=refuse)
        tries = 0
        for tag, start, chan in zip(tags, starts, chans):
            result = self.expect_job(self.ho_desc(tag, start), chan_side,
                                     note=f"overlapping handover {tag}",
                                     want_status=HANDED_OVER, want_chan=chan)
            tries += len(result.ho_tried)
            chan_side = self.channels(self.after(result), refuse=refuse)
        await self.publish()
        # Cycle budget: every command waits for the ready delay, its answer and, when taken,
        # its first grant; the dwells, code loads and records take far less than the
        # allowance per job.
        per_cmd = delays["ready"] + delays["answer"] + 8
        budget = tries * per_cmd + len(tags) * (delays["grant"] + 20_000)
        start_cycle = self.cycle()
        try:
            await self.wait_jobs(limit_cycles=budget)
        except AssertionError as err:
            raise AssertionError(f"hang: jobs {list(tags)} not complete {budget} cycles after "
                                 f"they were published (cycle {start_cycle}): {err}") from None
        # The last job's first grant may come after its job-done record.
        grants = self.handed_over()
        await self.wait_for(f"{grants} first slot grants",
                            lambda: int(self.dut.ho_grant_count_o.value) >= grants,
                            delays["grant"] + 2_000, step=16)
        self.check_overlap(tags, answers0)
        await self.check_latency(tags, answers0, delays["ready"])

    def handed_over(self) -> int:
        return sum(1 for _, exp in self.submitted if exp.status == HANDED_OVER)

    def check_overlap(self, tags, answers0: int) -> None:
        """Each later job's detection map was written before the earlier job's taken command
        was accepted, more than one dwell-and-decision time before (measured on the earlier
        job: from its map to its first command offer), so that its handover request met the
        earlier command still waiting."""
        taken = [it for it in self.answers()[answers0:] if it.result == 0]
        assert len(taken) == len(tags), \
            f"{len(taken)} commands taken for the {len(tags)} jobs {list(tags)}"
        first_offer = self.answers()[answers0].accept_cycle - int(self.dut.ho_ready_delay_i.value)
        map0 = self.map_records(tags[0])[-1].last_cycle
        confirm_time = first_offer - map0
        for k in range(1, len(tags)):
            later_map = self.map_records(tags[k])[-1].last_cycle
            asked = later_map + confirm_time
            accepted = taken[k - 1].accept_cycle
            self.logger.info(f"tag {tags[k]}: detection map out at cycle {later_map}, handover "
                             f"asked at about {asked}; tag {tags[k - 1]}'s command taken at "
                             f"{accepted}")
            assert asked < accepted, \
                f"stimulus: tag {tags[k]}'s handover request (about cycle {asked}) did not " \
                f"arrive while tag {tags[k - 1]}'s command waited (taken at {accepted})"

    async def check_latency(self, tags, answers0: int, ready: int) -> None:
        """ACQ_HO_LATENCY after the round counts from the last job's confirmation to its
        channel's first grant (acquisition unit page, "Handover latency"). That confirmation
        follows the job's detection map (the map records of a dwell leave before its result)
        and precedes its command's offer, which the stand-in took `ready` cycles after it
        became idle with the command waiting: so the register lies between the grant less
        (handshake - ready) and the grant less the end of the detection map."""
        latency = await self.regs.read(rm.HO_LATENCY)
        taken = [it for it in self.answers()[answers0:] if it.result == 0][-1]
        grant = self.grants()[-1]
        assert grant.chan == taken.chan, f"{grant}: the last command went to {taken}"
        map_end = self.map_records(tags[-1])[-1].last_cycle
        low = grant.cycle - (taken.accept_cycle - ready)
        high = grant.cycle + 1 - map_end
        self.logger.info(f"tag {tags[-1]}: ACQ_HO_LATENCY {latency}, bounds {low} .. {high}")
        assert low <= latency < high, \
            f"tag {tags[-1]}: ACQ_HO_LATENCY {latency}; its confirmation lies between its " \
            f"detection map (cycle {map_end}) and its command offer (at most cycle " \
            f"{taken.accept_cycle - ready}), its first grant at cycle {grant.cycle}: " \
            f"{low} .. {high - 1} expected"

