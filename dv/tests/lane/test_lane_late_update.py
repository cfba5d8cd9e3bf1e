"""acg_lane: late updates of loop-closed channels (lane page, "Epoch boundary and timing
contract"; architecture page, "Host shadow commits").

The traffic of lane_loop_update with every channel loop-closed (chan_cfg_t loop_closed = 1).
For each epoch e the test writes the update for boundary e + 2 on time, withholds it, writes a
stale update for boundary e + 1 (after that boundary was opened), or writes the update with a
host SHADOW commit. A loop-closed channel opening epoch 2 or later without a host commit at that
boundary or at the one before, and without a stored update for the epoch, must carry
late_update and keep its NCO words; epochs 0 and 1 never do. Every epoch's flags and values
against the reference model, which applies that rule; late epochs, epochs that took an update
and the boundary after a host commit must all occur.
"""

import pyuvm

from env.lane.lane_scoreboard import LaneScoreboard
from test_lane_loop_update import LaneLoopUpdateTest


@pyuvm.test()
class LaneLateUpdateTest(LaneLoopUpdateTest):
    SEED = 20261219
    LOOP_CLOSED = 1

    def check_late(self, flags):
        assert flags["late_update"] >= 3, f"too few late epochs: flags {flags}"
        early = [e for e in self.monitor.epochs if e["epoch_idx"] < 2 and e["flags"]["late_update"]]
        assert not early, f"late_update before epoch 2: {early[:2]}"
        # A boundary right after a host commit's: no update taken there, and not late.
        sb = LaneScoreboard(self.cfg, self.samples, self.profiles)
        after_host = 0
        for ch in self.channels:
            host = {e for e, _sh in sb.commit_epochs(ch, self.monitor)}
            mine = [e for e in self.monitor.epochs if e["chan"] == ch.chan]
            after_host += sum(1 for e in mine if e["epoch_idx"] - 1 in host
                              and e["epoch_idx"] not in host and e["epoch_idx"] >= 2)
        self.logger.info(f"{flags['late_update']} late epochs, {after_host} epochs after a "
                         f"host commit's boundary")
        assert after_host > 0, "no epoch opened right after a host commit's boundary"
