"""acg_sched power hooks: drain_i, parked_o, park_stop_i (doc/units/sched.rst, "Power hooks",
"Drain", "Run state of a channel").

Channels of every band run epoch slots. Round 1, drain and resume: drain_i rises at a random
time and stays high for one and a half epochs (every channel's next epoch is written
meanwhile); checked: no grant offered after DRAIN_SEEN cycles opens an epoch (the model's
at_bnd), every epoch open at the rise is run to its boundary, parked_o rises once that is done
(no slot granted or in flight, every running channel at a boundary) within PARKED_SLACK cycles
of the model's parked condition and is never high while the model has a slot in flight; START
is refused while draining and leaves the channel idle, STOP executes (the stopped channel
leaves the running set and parked_o stays high), SHADOW and READ execute; then drain_i falls
and the channels resume at their boundaries (the first grant of each is at the model's
next_idx, which is a boundary). Round 2, park stop:
drain_i rises, parked_o rises, park_stop_i pulses: every starting or running channel becomes
ChanQuiesced, no overrun event, nothing is granted; drain_i falls and the quiesced channels stay
stopped until START, which is done and runs them. Round 3, park_stop_i with a slot in flight
(outside the intended order): that channel stops at its slot end as ChanQuiesced. Every grant,
state and event against the reference model.
"""

import pyuvm
from cocotb.triggers import FallingEdge

from env.lane.lane_cfg import CHAN_IDLE, CHAN_QUIESCED, CHAN_RUNNING, CMD_READ, CMD_SHADOW, \
    CMD_STOP
from sched_test_base import SchedTestBase, legal_cfg, legal_shadow

EPOCH = {0: 4092, 1: 818}    # samples per epoch of each band: 81,840 core cycles each
EPOCH_CYCLES = 81_840
DRAIN_SEEN = 8       # decision latency of the grant path after drain_i rises, with margin
PARKED_SLACK = 6


@pyuvm.test()
class SchedDrainParkTest(SchedTestBase):
    MAX_CYCLES = 3_000_000
    SEED = 31

    async def run_phase(self):
        self.raise_objection()
        await self.reset()
        self.period = await self.setup_nominal_bands([50_000, 30_000])
        self.nch = min(8, self.num_local - 1)
        self.bands = {k: self.band_of(k) for k in range(self.nch)}
        for k in range(self.num_local):
            self.epoch_len[k] = EPOCH[self.bands.get(k, 0)]
        await self.load_lane_model(gap_cycles=1)
        for k in range(self.nch):
            await self.start(k)
        await self.cycles(3 * EPOCH_CYCLES)
        await self.round_drain_resume()
        await self.round_park_stop()
        await self.round_park_in_flight()
        mon = self.env.monitor
        assert not mon.overruns, f"{len(mon.overruns)} overrun events"
        model = self.check_common()
        self.check_parked(model)
        self.drop_objection()

    async def start(self, k):
        b = self.bands[k]
        item = await self.start_channel(k, self.wr_idx(b) - 256 - 320 * k, cfg=legal_cfg(band=b))
        assert item.answer == "done", f"START of local {k}: {item.answer}"

    async def drain_and_wait(self):
        await self.cycles(self.rng.randrange(100, 3000))
        self.set_drain(1)
        rise = self.now()
        for _ in range(20_000):
            if int(self.dut.parked_o.value):
                break
            await self.cycles(16)
        assert int(self.dut.parked_o.value), "parked_o never rose while draining"
        return rise

    async def round_drain_resume(self):
        mon = self.env.monitor
        rise = await self.drain_and_wait()
        model = self.reference()
        opened = [g for g in mon.grants if g["offer"] > rise + DRAIN_SEEN
                  and model.chans[g["chan"] // self.cfg["num_lanes"]].at_bnd.at(g["offer"] - 1)]
        assert not opened, f"{len(opened)} grants opened an epoch while draining: {opened[:2]}"
        for k in range(self.nch):
            assert self.state(k) == CHAN_RUNNING, f"local {k} in state {self.state(k)}"
            assert model.chans[k].at_bnd.at(self.now()), f"local {k} parked inside an epoch"
        # Commands while draining.
        idle = self.nch
        item = await self.start_channel(idle, self.wr_idx(0) - 256, cfg=legal_cfg())
        assert item.answer == "refused", f"START while draining answered {item.answer}"
        assert self.state(idle) == CHAN_IDLE, f"refused START: state {self.state(idle)}"
        item = await self.command(CMD_SHADOW, self.chan(1), shadow=legal_shadow(carr_rate=99))
        assert item.answer == "done", f"SHADOW while draining: {item.answer}"
        item = await self.command(CMD_READ, self.chan(1))
        assert item.answer == "done", f"READ while draining: {item.answer}"
        item = await self.command(CMD_STOP, self.chan(2))
        assert item.answer == "done", f"STOP while draining: {item.answer}"
        await self.cycles(20)
        assert self.state(2) == CHAN_IDLE and int(self.dut.parked_o.value), \
            f"after STOP: state {self.state(2)}, parked_o {int(self.dut.parked_o.value)}"
        # Held for one and a half epochs: every channel's next epoch is written meanwhile, and
        # none of them may begin.
        await self.cycles(3 * EPOCH_CYCLES // 2)
        assert int(self.dut.parked_o.value), "parked_o fell while draining"
        model = self.reference()
        opened = [g for g in mon.grants if g["offer"] > rise + DRAIN_SEEN
                  and model.chans[g["chan"] // self.cfg["num_lanes"]].at_bnd.at(g["offer"] - 1)]
        assert not opened, f"{len(opened)} grants opened an epoch while draining: {opened[:2]}"
        # Resume.
        low = self.now()
        self.set_drain(0)
        await self.cycles(2 * EPOCH_CYCLES)
        model = self.reference()
        for k in range(self.nch):
            if k == 2:
                continue
            after = [g for g in mon.grants if g["chan"] == self.chan(k) and g["offer"] > low]
            assert after, f"local {k} not resumed after the drain"
            assert model.chans[k].at_bnd.at(after[0]["offer"] - 1), \
                f"local {k} resumed inside an epoch"
        await self.start(2)

    async def round_park_stop(self):
        mon = self.env.monitor
        await self.cycles(3 * EPOCH_CYCLES)
        await self.drain_and_wait()
        events = len(mon.overruns)
        await self.park_stop()
        pulse = self.now()
        await self.cycles(50)
        for k in range(self.nch):
            assert self.state(k) == CHAN_QUIESCED, f"local {k} in state {self.state(k)} after " \
                f"park_stop_i"
        assert len(mon.overruns) == events, "park_stop_i raised an overrun event"
        self.set_drain(0)
        await self.cycles(20_000)
        late = [g for g in mon.grants if g["offer"] > pulse]
        assert not late, f"{len(late)} grants after park_stop_i"
        for k in range(self.nch):
            assert self.state(k) == CHAN_QUIESCED, f"local {k}: state {self.state(k)}"
        for k in range(self.nch):
            await self.start(k)
        await self.cycles(3 * EPOCH_CYCLES)
        for k in range(self.nch):
            assert self.state(k) == CHAN_RUNNING, f"local {k} after START from quiesced: " \
                f"state {self.state(k)}"

    async def round_park_in_flight(self):
        mon = self.env.monitor
        for _ in range(100_000):
            if len(mon.grants) > len(mon.dones):
                break
            await FallingEdge(self.dut.clk)
        g = mon.grants[-1]
        k = g["chan"] // self.cfg["num_lanes"]
        await self.park_stop()
        await self.cycles(20)
        ended = [d for d in mon.dones if d["chan"] == g["chan"] and d["cycle"] >= g["cycle"]]
        if not ended:
            assert self.state(k) == CHAN_RUNNING, \
                f"local {k} with its slot in flight: state {self.state(k)} before its slot end"
        for _ in range(10_000):
            if [d for d in mon.dones if d["chan"] == g["chan"] and d["cycle"] >= g["cycle"]]:
                break
            await self.cycles(4)
        await self.cycles(20)
        for j in range(self.nch):
            assert self.state(j) == CHAN_QUIESCED, f"local {j}: state {self.state(j)}"

    def check_parked(self, model):
        """parked_o against the model: never high with a slot in flight (after PARKED_SLACK
        cycles), and high within PARKED_SLACK cycles of the model's parked condition while
        draining."""
        mon = self.env.monitor
        h = {}
        level = 0
        changes = sorted(mon.parked)
        end = self.now()
        idx = 0
        for t in range(0, end, 32):
            while idx < len(changes) and changes[idx][0] <= t:
                level = changes[idx][1]
                idx += 1
            h[t] = level
        problems = []
        chans = range(self.nch + 1)       # the channels the test starts
        for t, level in h.items():
            window = range(max(t - PARKED_SLACK, 0), t + 1)
            flight = [k for k in chans if all(model.chans[k].flight.at(x) for x in window)]
            if level and flight:
                problems.append(f"cycle {t}: parked_o high with local {flight[0]} in flight")
            active = [k for k in chans if model.chans[k].state.at(t) in (1, 2)]
            parked = all(model.chans[k].at_bnd.at(x) and not model.chans[k].flight.at(x)
                         for k in active for x in window)
            if model.drain.at(t - PARKED_SLACK) and parked and not level \
                    and model.drain.at(t) and t > PARKED_SLACK * 4:
                problems.append(f"cycle {t}: parked_o low, the model parked since "
                                f"{t - PARKED_SLACK}")
            if len(problems) > 5:
                break
        assert not problems, "parked_o: " + "; ".join(problems)
