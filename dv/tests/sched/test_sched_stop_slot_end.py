"""acg_sched: STOP colliding with a slot end (doc/units/sched.rst, "Run state of a channel",
"Channel commands": STOP is always accepted, answered in the next cycle or at the slot end;
"Assertions": STOP never meets a grant or a slot end of the same channel).

Channels run epoch slots of known length; for each trial the test waits for a grant of the
target channel to be taken, predicts the cycle of its slot end from the lane model's timing
(one group per cycle from the end of the slot before) and sends a STOP whose check
cycle falls DELTA cycles from that slot end, for DELTA = -3 .. +3, twice (so the STOP
lands before, on and after the slot end, and on the re-key and the next grant). Checks per
trial: one answer, done; the channel ChanIdle; no grant of it offered after the STOP's answer;
as many slot ends as grants; the other channels keep running. After every trial the channel is
started again. Every grant, state and event against the reference model.
"""

import pyuvm
from cocotb.triggers import FallingEdge

from env.lane.lane_cfg import CHAN_IDLE, CHAN_RUNNING, CMD_STOP
from sched_test_base import SchedTestBase, legal_cfg

EPOCH_GROUPS = 200
DELTAS = (-3, -2, -1, 0, 1, 2, 3)


@pyuvm.test()
class SchedStopSlotEndTest(SchedTestBase):
    MAX_CYCLES = 900_000
    SEED = 9

    async def run_phase(self):
        self.raise_objection()
        await self.reset()
        lane = self.cfg["lane_samples"]
        epoch = EPOCH_GROUPS * lane
        period = 2 * lane          # the writer at a quarter of the lane's rate
        await self.setup_bands([100_000] * self.nb, [period] * self.nb, [4] * self.nb)
        nch = 4
        for k in range(nch):
            self.epoch_len[k] = epoch
        await self.load_lane_model(gap_cycles=0)
        for k in range(nch):
            item = await self.start_channel(k, self.wr_idx(0) - 256 - 64 * k, cfg=legal_cfg())
            assert item.answer == "done"
        mon = self.env.monitor
        target = 0
        hits = {}
        for trial, delta in enumerate(DELTAS * 2):
            chan = self.chan(target)
            # Let the channel reach whole-epoch slots, then wait for one of its grants.
            await self.cycles(3 * epoch * period // 8)
            seen = len(mon.grants)
            for _ in range(100_000):
                mine = [g for g in mon.grants[seen:] if g["chan"] == chan]
                if mine:
                    break
                await FallingEdge(self.dut.clk)
            else:
                raise AssertionError(f"trial {trial}: no grant of channel {chan}")
            g = mine[0]
            # The lane runs its slots in grant order: this one starts when the one before ends.
            idx = mon.grants.index(g)
            while len(mon.dones) < idx:
                await FallingEdge(self.dut.clk)
            prev_end = mon.dones[idx - 1]["cycle"] if idx else 0
            end = max(g["cycle"], prev_end) + self.slot_groups(g, epoch)
            check = end + delta
            while self.now() < check - 2:
                await FallingEdge(self.dut.clk)
            # The command is taken at the next rising edge; it is checked one cycle later.
            item = await self.command(CMD_STOP, chan)
            assert item.answer == "done", f"trial {trial}: STOP answered {item.answer}"
            hits[delta] = hits.get(delta, []) + [item.taken_cycle + 1 - self.slot_end_near(
                chan, item.taken_cycle)]
            await self.cycles(100)
            assert self.state(target) == CHAN_IDLE, \
                f"trial {trial} (delta {delta}): state {self.state(target)} after STOP"
            late = [x for x in mon.grants if x["chan"] == chan and x["offer"] > item.answer_cycle]
            assert not late, f"trial {trial}: grant after the STOP's answer: {late[:1]}"
            grants = [x for x in mon.grants if x["chan"] == chan]
            dones = [x for x in mon.dones if x["chan"] == chan]
            assert len(grants) == len(dones), \
                f"trial {trial}: {len(grants)} grants, {len(dones)} slot ends"
            for k in range(nch):
                if k != target:
                    assert self.state(k) == CHAN_RUNNING, f"local {k}: state {self.state(k)}"
            item = await self.start_channel(target, self.wr_idx(0) - 256, cfg=legal_cfg())
            assert item.answer == "done", f"trial {trial}: restart {item.answer}"
            target = (target + 1) % nch
        offsets = sorted(x for v in hits.values() for x in v)
        self.logger.info(f"STOP check cycle minus slot end per trial: {offsets}")
        assert 0 in offsets, f"no STOP checked in the cycle of a slot end: {offsets}"
        assert any(x < 0 for x in offsets) and any(x > 0 for x in offsets), \
            f"the STOPs did not land on both sides of a slot end: {offsets}"
        self.check_common()
        self.drop_objection()

    def slot_groups(self, g, epoch):
        """Groups the lane model runs for grant g: up to max_groups or to the group the
        channel's next boundary cuts (boundaries every epoch samples from its first grant)."""
        lane = self.cfg["lane_samples"]
        firsts = [x for x in self.env.monitor.grants
                  if x["chan"] == g["chan"] and x["first"] and x["offer"] <= g["offer"]]
        base = firsts[-1]["start_idx"]
        boundary = base + ((g["start_idx"] - base) // epoch + 1) * epoch
        return min(g["max_groups"], -(-(boundary - g["start_idx"]) // lane))

    def slot_end_near(self, chan, cycle):
        """The slot end of chan nearest to cycle."""
        ends = [d["cycle"] for d in self.env.monitor.dones if d["chan"] == chan]
        assert ends, f"channel {chan} has no slot end"
        return min(ends, key=lambda c: abs(c - cycle))
