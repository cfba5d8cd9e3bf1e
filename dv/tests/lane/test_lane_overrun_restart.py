"""acg_lane: a loop-closed channel stopped by an overrun and started again.

Phase 1 is the traffic of lane_overrun with both channels loop-closed (chan_cfg_t
loop_closed = 1) and no loop update sent: the victim lags behind the writer across the buffer
wraparound until a group comes back as SbufOverrun; its open epoch is emitted up to that group
with the overrun flag and it stops. A host SHADOW commit is then written to the stopped victim,
and a new START (a new run generation) places it 2,048 samples behind the writer with other
code, phases and words; phase 2 gives it slots of 256 groups alone. The new run must start
from its own START (lane page, "Slot ends" and "Epoch boundary and timing contract"): epoch 0
at the new start index with zero accumulators and no overrun, the commit written before the
START not applied, late_update from the new run's epoch 2 on (no update arrives), never
before. Every epoch of both runs of the victim and of the other channel against the reference
model, each run of the victim on its own (its generation, its slots).
"""

import pyuvm

from env.lane.lane_scoreboard import LaneScoreboard
from test_lane_overrun import LaneOverrunTest
from test_lane_stale_update import RunView


@pyuvm.test()
class LaneOverrunRestartTest(LaneOverrunTest):
    SEED = 31337

    def closed_channel(self, k, start_idx):
        ch = self.random_channel(k, start_idx, code_len=(100, 200))
        ch.cfg["loop_closed"] = 1
        return ch

    def make_channels(self, wr0):
        return (self.closed_channel(0, wr0 - self.window + 6000),
                self.closed_channel(1, wr0 - 2000))

    async def run_phase(self):
        self.raise_objection()
        await self.reset()
        await self.load_stimulus()
        self.set_profiles({p: self.random_profile() for p in range(self.cfg["num_profiles"])})
        victim, other, bad, _size, _wr0 = await self.lag_to_overrun()
        victim.gen = self.ram.gen[victim.chan]
        mon = self.monitor
        # Restart: a commit to the stopped channel, then a new START behind the writer.
        await self.commit(victim, dict(self.random_shadow(), code_rate=0x3800_0000))
        start = (self.wr_idx(0) - 2048) // 64 * 64
        again = self.closed_channel(0, start)
        again.min_epochs = 4
        await self.start_channel(again)
        again.gen = self.ram.gen[again.chan]
        t_restart = int(self.dut.ram_cmd_cycle_o.value)
        # The test scheduler goes on after the entries it has played: the whole script again.
        self.script += [(again.chan, 256)] * 40
        await self.run_script(self.script)
        await self.wait_done(400_000)
        # Checks, each run of the victim on its own.
        sb = LaneScoreboard(self.cfg, self.samples, self.profiles)
        old = RunView(mon, victim.chan, victim.gen, 0, t_restart)
        new = RunView(mon, again.chan, again.gen, t_restart, None)
        n_old = sb.check_channel(victim, old)
        n_new = sb.check_channel(again, new)
        n_other = sb.check_channel(other, mon)
        ve = [e for e in old.epochs if e["chan"] == victim.chan]
        assert ve and ve[-1]["flags"]["overrun"] and ve[-1]["end_idx"] == bad, \
            f"victim's last epoch {ve[-1:]}"
        ne = [e for e in new.epochs if e["chan"] == again.chan]
        assert ne[0]["epoch_idx"] == 0 and ne[0]["start_idx"] == start, \
            f"the new run's first epoch {ne[0]}"
        assert not any(e["flags"]["overrun"] for e in ne), "the new run overran"
        assert not ne[0]["flags"]["shadow_host"], "the new run took the commit before its START"
        late = [e["epoch_idx"] for e in ne if e["flags"]["late_update"]]
        assert late and min(late) == 2, f"the new run's late epochs {late}"
        assert len(mon.dones) == len(mon.grants), \
            f"{len(mon.grants)} grants, {len(mon.dones)} slot ends"
        self.logger.info(f"victim: {n_old} epochs to the overrun at {bad}, then {n_new} epochs "
                         f"of the new run (late {late[:8]} ...); other channel {n_other} epochs")
        self.drop_objection()
