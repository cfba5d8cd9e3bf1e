"""Acquisition, ACQ_HO_LATENCY against the scheduler stand-in's delays. The register counts core
cycles from the cycle a job is confirmed to the first slot grant of its channel (acquisition
unit page, "Handover latency"). The same job (same descriptor and samples, the unit idle
before it, the channel states reloaded, the map port never stalled) is confirmed at the same
distance before its first command offer in every run, so the register must grow by exactly
the delays the test adds: the stand-in's ready delay (cycles from the offer to the handshake)
and answer delay (handshake to answer) once per command sent, and its grant delay (done answer
to first grant) once. With one refused candidate each of the two commands carries the ready and
answer delays. A handover that ends without a grant (NoChannel: every candidate refused;
HoCfgError: the START found illegal) leaves the register unchanged, and the next confirmation
restarts the count. Besides: the register is at least the time from the first command's offer
to the grant, and the job-done records equal the model's."""

import copy

import pyuvm
from cocotb.triggers import ClockCycles

import acg_model.params as mp

from env.acq import acq_regmap as rm
from env.acq.acq_ho_corner_base import HANDED_OVER, AcqHoCornerBase

NO_CHANNEL = 4
HO_CFG_ERROR = 10
START_IDX = 400


@pyuvm.test()
class AcqHandoverLatencyTest(AcqHoCornerBase):
    SEED = 6327
    WATCHDOG_CYCLES = 400_000

    async def run_body(self):
        await self.setup_handover(pool=0b0011_1100)   # candidates 2, 3, 4, 5
        self.map_agent_stall_off()
        self.tag = 0x60
        self.desc = self.ho_desc(self.tag, START_IDX)
        # Base: the first candidate takes the command at once.
        base = await self.run_one("base", ready=0, answer=2, grant=20)
        runs = [("ready delay", dict(ready=300, answer=2, grant=20), (), 300),
                ("grant delay", dict(ready=0, answer=2, grant=700), (), 680),
                ("all three delays", dict(ready=250, answer=90, grant=500), (), 250 + 88 + 480),
                ("long ready delay", dict(ready=3_000, answer=2, grant=20), (), 3_000)]
        for note, delays, refuse, added in runs:
            latency = await self.run_one(note, refuse=refuse, **delays)
            assert latency == base + added, \
                f"{note} ({delays}): ACQ_HO_LATENCY {latency}, the base run gave {base} and " \
                f"the stand-in adds {added} cycles: {base + added} expected"
        # One refused candidate: two commands to the grant.
        base1 = await self.run_one("one refusal", refuse=(2,), ready=0, answer=2, grant=20)
        assert base1 > base, f"ACQ_HO_LATENCY {base1} with a refused command, {base} without"
        delays = dict(ready=200, answer=50, grant=300)
        added = 2 * 200 + 2 * (50 - 2) + (300 - 20)
        latency = await self.run_one("one refusal, delays", refuse=(2,), **delays)
        assert latency == base1 + added, \
            f"one refusal ({delays}): ACQ_HO_LATENCY {latency}, the run with one refusal and " \
            f"no delay gave {base1}, the two commands and the grant add {added}: " \
            f"{base1 + added} expected"
        # No grant: the register keeps the last value.
        before = await self.regs.read(rm.HO_LATENCY)
        assert before == latency
        await self.run_one("no channel", refuse=(2, 3, 4, 5), status=NO_CHANNEL,
                           ready=100, answer=20, grant=20)
        await self.run_one("configuration error", cfg_error=(2,), status=HO_CFG_ERROR,
                           ready=100, answer=20, grant=20)
        # The next confirmation restarts the count.
        latency = await self.run_one("after the jobs without a grant", ready=120, answer=2,
                                     grant=20)
        assert latency == base + 120, \
            f"ACQ_HO_LATENCY {latency} after jobs without a grant: the count must restart at " \
            f"the confirmation ({base} + 120 = {base + 120} expected)"
        await self.final_checks()

    def map_agent_stall_off(self) -> None:
        self.sink.set_stall(0)

    async def run_one(self, note: str, refuse=(), cfg_error=(), status: int = HANDED_OVER,
                      ready: int = 0, answer: int = 2, grant: int = 20) -> int:
        """Run the job alone with these stand-in rules; returns ACQ_HO_LATENCY after it."""
        await self.wait_idle()
        self.ho.load_states({})
        self.ho.set_refuse(list(refuse))
        self.ho.set_cfg_error(list(cfg_error))
        self.ho.set_delays(ready=ready, answer=answer, grant=grant)
        await ClockCycles(self.dut.clk_o, 8)
        before = await self.regs.read(rm.HO_LATENCY)
        answers0 = len(self.answers())
        grants0 = int(self.dut.ho_grant_count_o.value)
        self.tag += 1
        desc = copy.deepcopy(self.desc)
        desc.tag = self.tag
        if cfg_error:
            desc.codes[0] = self.bad_code
        chans = self.channels({}, refuse=refuse)
        want_chan = None if status == NO_CHANNEL else min(
            c for c in range(self.acq.num_channels) if (self.pool >> c) & 1 and c not in refuse)
        self.expect_job(desc, chans, note=note,
                        want_status=status, want_chan=want_chan)
        await self.publish()
        await self.wait_jobs(limit_cycles=40_000 + 4 * (ready + answer) + grant)
        if status == HANDED_OVER:
            await self.wait_for(f"{note}: the first slot grant",
                                lambda: int(self.dut.ho_grant_count_o.value) > grants0,
                                grant + 1_000, step=4)
        else:
            await ClockCycles(self.dut.clk_o, grant + 200)
            assert int(self.dut.ho_grant_count_o.value) == grants0, f"{note}: a first grant"
        await ClockCycles(self.dut.clk_o, 8)
        latency = await self.regs.read(rm.HO_LATENCY)
        cmds = self.answers()[answers0:]
        if status != HANDED_OVER:
            assert latency == before, \
                f"{note}: ACQ_HO_LATENCY {before} before the job, {latency} after it (a handover " \
                f"without a grant leaves it unchanged)"
            self.logger.info(f"{note}: ACQ_HO_LATENCY {latency} kept, {len(cmds)} commands")
            return latency
        grant_item = self.grants()[-1]
        # The job was confirmed before its first command was offered, which was `ready`
        # cycles before that command's handshake.
        offered = cmds[0].accept_cycle - ready
        low = grant_item.cycle - offered
        assert latency >= low, \
            f"{note}: ACQ_HO_LATENCY {latency}, below the {low} cycles from the first command " \
            f"offer (cycle {offered}) to the first grant (cycle {grant_item.cycle})"
        assert grant_item.chan == want_chan, f"{note}: {grant_item}, channel {want_chan} expected"
        self.logger.info(f"{note}: ACQ_HO_LATENCY {latency} (ready {ready}, answer {answer}, "
                         f"grant {grant}, {len(cmds)} commands, offer to grant {low})")
        assert mp.CHAN_RUNNING == self.ho.read_states()[want_chan]
        return latency
