"""acg_lane: a loop-closed channel stopped in the middle of an epoch and started again.

The traffic of lane_stale_update (channel X started three times while channel Y runs, loop
updates of the current and of other generations, updates held valid around each START) with
both channels loop-closed (chan_cfg_t loop_closed = 1). Before each new START of X the test
stops X in the middle of an epoch: when X's last slot closed an epoch it is given one more
slot of SlotGroupsMin groups, shorter than any of its epochs, so the old run leaves an open
epoch with stored accumulators; then a host SHADOW commit is written to X, which no boundary of
the old run takes. The new run must start from its own START alone (lane page, "Epoch boundary
and timing contract"; channel state RAM page, "Operations"): epoch 0 opened with zero
accumulators at the new start index, neither the pending commit nor an update of the old run
applied, late_update from the new run's epoch 2 on for every boundary whose update was
withheld or came from another run, never before. Every epoch of every run of X and of Y against
the reference model (per run, as lane_stale_update checks it); each restart must have been
from an open epoch, and every run of X after the first must show late epochs.
"""

import pyuvm
from cocotb.triggers import FallingEdge

from env.lane.lane_cfg import SLOT_GROUPS_MIN
from env.lane.lane_channel import LaneChannel
from test_lane_stale_update import LaneStaleUpdateTest, RunView


@pyuvm.test()
class LaneRestartClosedTest(LaneStaleUpdateTest):
    SEED = 90210

    def new_run(self, k: int, start_idx: int) -> LaneChannel:
        ch = super().new_run(k, start_idx)
        ch.cfg["loop_closed"] = 1
        return ch

    async def play(self, ch: LaneChannel) -> None:
        await super().play(ch)
        if not hasattr(self, "open_stops"):
            self.open_stops = 0
        mine = [d for d in self.monitor.dones if d["chan"] == ch.chan]
        if mine[-1]["epoch_closed"]:
            # One short slot more: the run stops inside an epoch.
            self.script += [(ch.chan, SLOT_GROUPS_MIN)]
            await FallingEdge(self.dut.clk)
            await self.run_script(self.script)
            await self.wait_done(200_000)
            mine = [d for d in self.monitor.dones if d["chan"] == ch.chan]
        assert not mine[-1]["epoch_closed"] and not mine[-1]["overrun"], \
            f"channel {ch.chan} generation {ch.gen}: the last slot before the stop {mine[-1]}"
        self.open_stops += 1
        # A host commit that no boundary of this run takes: pending when the next START comes.
        await self.commit(ch, dict(self.random_shadow(), code_rate=0x3800_0000))

    def check_runs(self, runs_x: list, y: LaneChannel) -> None:
        super().check_runs(runs_x, y)
        mon = self.monitor
        assert self.open_stops >= len(runs_x) - 1, f"{self.open_stops} stops inside an epoch"
        for ch in runs_x + [y]:
            view = RunView(mon, ch.chan, ch.gen, ch.t0, getattr(ch, "t1", None))
            mine = [e for e in view.epochs if e["chan"] == ch.chan]
            late = [e["epoch_idx"] for e in mine if e["flags"]["late_update"]]
            assert all(e >= 2 for e in late), \
                f"channel {ch.chan} generation {ch.gen}: late_update at epochs {late}"
            assert not mine[0]["flags"]["shadow_host"], \
                f"channel {ch.chan} generation {ch.gen}: epoch 0 took a host commit"
            self.logger.info(f"channel {ch.chan} generation {ch.gen}: late epochs {late}")
            if ch.chan == self.x and ch.gen > 1:
                assert late, f"channel {ch.chan} generation {ch.gen}: no late epoch"
