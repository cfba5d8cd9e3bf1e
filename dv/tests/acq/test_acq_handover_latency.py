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
restarts the count. A second job confirmed while the first job's command still waits counts
from its own confirmation: with a longer ready delay its register value grows exactly as much
as the cycle of its first grant. Besides: the register is at least the time from the first
command's offer to the grant, and the job-done records equal the model's."""

import copy

import pyuvm
from cocotb.triggers import ClockCycles

import acg_model.params as mp

from env.acq import acq_regmap as rm
from env.acq.acq_ho_corner_base import HANDED_OVER, AcqHoCornerBase

NO_CHANNEL = 4
HO_CFG_ERROR = 10
START_IDX = 400
CONF_SLACK = 32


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
        # A second job confirmed while the first job's command waits: its count starts at its
        # own confirmation, which does not move with the stand-in's delays, so its register
        # value moves exactly as its first grant does.
        # The confirmation's own cycle may move by a few cycles between the runs (the
        # implementation's timing: coherent copy alternation, fetch): measured by the end of the
        # second job's detection map, and at most CONF_SLACK more for its confirmation dwell.
        l1, g1, m1 = await self.run_pair(1_800)
        l2, g2, m2 = await self.run_pair(3_300)
        want = l1 + (g2 - g1) - (m2 - m1)
        assert abs(l2 - want) <= CONF_SLACK, \
            f"second job of a pair: ACQ_HO_LATENCY {l1} and {l2} with ready delays 1,800 and " \
            f"3,300; its first grant {g1} and {g2}, its detection map's end {m1} and {m2} " \
            f"cycles after the publish: the register must move with the grant, as the job's " \
            f"confirmation does not wait for the first job's command ({want} +- {CONF_SLACK} " \
            f"expected)"
        await self.final_checks()

    def map_agent_stall_off(self) -> None:
        """No map back-pressure and a fixed read latency: the same job runs the same way."""
        self.sink.set_stall(0)
        self.memory.lat_min = self.memory.lat_max = 8

    async def run_pair(self, ready: int) -> tuple[int, int, int]:
        """Two handover jobs published together, the stand-in slow to take a command; returns
        ACQ_HO_LATENCY after the second job's first grant, and that grant's cycle and the end of
        the second job's detection map, both from the publish."""
        await self.wait_idle()
        self.ho.load_states({})
        self.ho.set_refuse([])
        self.ho.set_cfg_error([])
        self.ho.set_delays(ready=ready, answer=2, grant=20)
        await ClockCycles(self.dut.clk_o, 8)
        answers0 = len(self.answers())
        grants0 = int(self.dut.ho_grant_count_o.value)
        tags = []
        chans = self.channels({})
        for start in (START_IDX, START_IDX + 3_500):
            self.tag += 1
            desc = copy.deepcopy(self.desc)
            desc.tag = self.tag
            desc.start_idx = start
            tags.append(self.tag)
            want = min(c for c in range(self.acq.num_channels)
                       if (self.pool >> c) & 1 and chans.states.get(c, 0) == mp.CHAN_IDLE)
            result = self.expect_job(desc, chans, note=f"pair, ready delay {ready}",
                                     want_status=HANDED_OVER, want_chan=want)
            chans = self.channels(self.after(result))
        published = self.cycle()
        await self.publish()
        await self.wait_jobs(limit_cycles=40_000 + 4 * ready)
        await self.wait_for("the pair's first grants",
                            lambda: int(self.dut.ho_grant_count_o.value) >= grants0 + 2,
                            1_000, step=4)
        await ClockCycles(self.dut.clk_o, 8)
        latency = await self.regs.read(rm.HO_LATENCY)
        cmds = [it for it in self.answers()[answers0:] if it.result == 0]
        grant = self.grants()[-1]
        # The second job asked for its handover while the first one's command waited: its
        # detection map (followed by its confirmation dwell) left well before the first
        # job's command was taken, by more than the first job's own map-to-offer time.
        first_offer = cmds[0].accept_cycle - ready
        confirm_time = first_offer - self.map_records(tags[0])[-1].last_cycle
        asked = self.map_records(tags[1])[-1].last_cycle + confirm_time
        assert asked < cmds[0].accept_cycle, \
            f"stimulus: tag {tags[1]} asked at about cycle {asked}, after tag {tags[0]}'s " \
            f"command was taken ({cmds[0].accept_cycle})"
        self.logger.info(f"pair with ready delay {ready}: ACQ_HO_LATENCY {latency}, second grant "
                         f"{grant.cycle - published} cycles after the publish, second job "
                         f"asked at about {asked - published}")
        return latency, grant.cycle - published, \
            self.map_records(tags[1])[-1].last_cycle - published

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
