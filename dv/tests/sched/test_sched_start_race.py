"""acg_sched: START racing a band stop (doc/units/sched.rst, "START racing a band stop"; the
interfaces page: host_cmd_refused_o for a START whose band stopped or started between its check
and its channel RAM handshake, CHAN_CMD_STATUS "refused").

The channel RAM model holds its ready low (stall 100 %) so that a START stays between its check
and its RAM handshake; meanwhile the test moves the START's band: a stop; a stop and a start
(two edges, the next run); a stop, start and stop (three edges). Then the RAM takes the START.
Each such START is refused (one refused pulse, no done), the channel keeps its stopped state
(ChanIdle, or ChanOverrun for a channel stopped by an earlier band stop) and is never granted;
a START of a channel on the other band (handset) in the same window is not disturbed; a START
with no band edge before its handshake takes effect (control case with the same stall). After
the band runs again, a START of the refused channel is done and runs. Every grant, state and
event against the reference model.
"""

import cocotb
import pyuvm

from env.lane.lane_cfg import CHAN_IDLE, CHAN_OVERRUN, CHAN_RUNNING
from sched_test_base import SchedTestBase, legal_cfg

EPOCH = 4092                 # band 0 at D = 4: 81,840 core cycles


@pyuvm.test()
class SchedStartRaceTest(SchedTestBase):
    MAX_CYCLES = 600_000
    SEED = 29

    async def run_phase(self):
        self.raise_objection()
        await self.reset()
        handset = self.nb == 2
        period = await self.setup_nominal_bands([50_000, 30_000])
        for k in range(self.num_local):
            self.epoch_len[k] = EPOCH
        await self.load_lane_model(gap_cycles=1)
        # Control: a START with the stall and no band edge is done.
        item = await self.stalled_start(0, edges=0)
        assert item.answer == "done", f"START without a band edge: {item.answer}"
        await self.cycles(3000)
        assert self.state(0) == CHAN_RUNNING, f"control channel in state {self.state(0)}"
        k = 1
        for edges in (1, 2, 3):
            item = await self.stalled_start(k, edges)
            assert item.answer == "refused", f"START with {edges} band edges before its RAM " \
                f"handshake answered {item.answer}"
            await self.cycles(200)
            assert self.state(k) == CHAN_IDLE, \
                f"refused START ({edges} edges): local {k} in state {self.state(k)}"
            mon = self.env.monitor
            assert not [g for g in mon.grants if g["chan"] == self.chan(k)], \
                f"a refused START was granted ({edges} edges)"
            # The band runs again for the next case.
            if not self.running & 1:
                self.set_running(self.running | 1)
                await self.cycles(2)
            k += 1
        # The control channel was stopped by the first band stop.
        assert self.state(0) == CHAN_OVERRUN, f"channel 0 in state {self.state(0)}"
        if handset:
            # A START on band 1 while band 0 moves: not refused.
            item = await self.stalled_start(k, edges=1, band=1)
            assert item.answer == "done", f"START on the other band answered {item.answer}"
            k += 1
            self.set_running(self.running | 1)
            await self.cycles(2)
        # The refused channels start on the running band.
        for j in range(1, 4):
            item = await self.start_channel(j, self.wr_idx(0) - 512, cfg=legal_cfg())
            assert item.answer == "done", f"START of local {j} after the race: {item.answer}"
        await self.cycles(4 * EPOCH * period[0] // 8)
        for j in range(1, k):
            assert self.state(j) == CHAN_RUNNING, f"local {j} in state {self.state(j)}"
        self.check_common()
        self.drop_objection()

    async def stalled_start(self, k, edges, band=0):
        """START local k on band `band` with the RAM stalled; `edges` band-0 edges between its
        check and its RAM handshake."""
        dut = self.dut
        dut.ram_stall_pct_i.value = 100
        cocotb.start_soon(self.move_band(edges))
        item = await self.start_channel(k, self.wr_idx(band) - 512, cfg=legal_cfg(band=band))
        return item

    async def move_band(self, edges):
        await self.cycles(30)    # the START is taken and checked, its RAM offer waits
        for _ in range(edges):
            self.set_running(self.running ^ 1)
            await self.cycles(6)
        await self.cycles(10)
        self.dut.ram_stall_pct_i.value = 0
