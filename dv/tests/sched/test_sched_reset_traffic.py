"""acg_sched: reset under traffic (requirements, "Verification and sign-off": reset under
traffic, from random initial state).

Channels of every band run epoch slots with commands in flight; rst_ni falls at a random phase
inside a core-clock cycle, in the middle of slots and, in the second round, while a START
waits for its channel RAM handshake. After reset: every channel is ChanIdle, nothing is
granted, no slot end, event or command answer appears from before the reset, and parked_o is
high with no channel running. The channels are then started again and run as on a fresh
scheduler. Each run between resets is checked against the reference model on its own.
"""

import cocotb
import pyuvm
from cocotb.triggers import FallingEdge, Timer

from env.lane.lane_cfg import CHAN_IDLE, CHAN_RUNNING, CMD_START, CORE_PERIOD_PS
from sched_test_base import SchedTestBase, legal_cfg, legal_shadow

EPOCH = {0: 4092, 1: 818}    # samples per epoch of each band: 81,840 core cycles each
EPOCH_CYCLES = 81_840


@pyuvm.test()
class SchedResetTrafficTest(SchedTestBase):
    MAX_CYCLES = 1_500_000
    SEED = 17

    async def run_phase(self):
        self.raise_objection()
        await self.reset()
        nch = min(8, self.num_local - 1)   # one channel left for the START the reset cuts
        for rnd in range(3):
            await self.traffic(nch)
            await self.cycles(self.rng.randrange(1000, 9000))
            self.check_common()
            if rnd == 1:
                # A START waiting for its channel RAM handshake when the reset falls.
                self.dut.ram_stall_pct_i.value = 100
                cocotb.start_soon(self.command_no_wait(nch))
                await self.cycles(20)
            await self.async_reset()
            await self.cycles(400)
            mon = self.env.monitor
            assert not mon.grants and not mon.dones, \
                f"{len(mon.grants)} grants and {len(mon.dones)} slot ends after the reset"
            assert not mon.overruns and not mon.cfg_errors, "events after the reset"
            assert int(self.dut.cmd_done_o.value) == 0 and int(self.dut.cmd_refused_o.value) \
                == 0, "a command answered after the reset"
            for k in range(self.num_local):
                assert self.state(k) == CHAN_IDLE, f"local {k} in state {self.state(k)}"
            assert int(self.dut.parked_o.value) == 1, "parked_o low with no channel running"
        self.drop_objection()

    async def traffic(self, nch):
        period = await self.setup_nominal_bands([50_000, 30_000])
        for k in range(nch):
            self.epoch_len[k] = EPOCH[self.band_of(k)]
        await self.load_lane_model(gap_cycles=1)
        for k in range(nch):
            b = self.band_of(k)
            item = await self.start_channel(k, self.wr_idx(b) - 256 - 448 * k,
                                            cfg=legal_cfg(band=b))
            assert item.answer == "done", f"START of local {k}: {item.answer}"
        await self.cycles(3 * EPOCH_CYCLES)
        for k in range(nch):
            assert self.state(k) == CHAN_RUNNING, f"local {k} in state {self.state(k)}"

    async def command_no_wait(self, k):
        """Offer a START and leave it to the reset (the driver is not used: it would wait
        for the answer)."""
        dut = self.dut
        await FallingEdge(dut.clk)
        dut.host_cmd_i.value = self.types.host_cmd.pack({
            "op": CMD_START, "chan": self.chan(k), "cfg": legal_cfg(),
            "start": {"start_idx": self.wr_idx(0) - 256}, "shadow": legal_shadow()})
        dut.host_cmd_valid_i.value = 1
        await FallingEdge(dut.clk)
        dut.host_cmd_valid_i.value = 0

    async def async_reset(self):
        """rst_ni low at a random phase inside a cycle, for a few cycles, then the harness
        reset sequence."""
        dut = self.dut
        await FallingEdge(dut.clk)
        await Timer(self.rng.randrange(1, CORE_PERIOD_PS - 1), "ps")
        dut.rst_ni.value = 0
        await Timer(3 * CORE_PERIOD_PS, "ps")
        self.dut.ram_stall_pct_i.value = 0
        await self.reset()
        await self.load_lane_model(gap_cycles=1)
