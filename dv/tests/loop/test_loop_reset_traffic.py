"""acg_loop: reset asserted in the middle of traffic.

Random channels run rounds of epochs with random lock results and back-pressure; while epochs
are queued, in the schedule and waiting in the record buffer, the reset is asserted for a few
cycles at a random point. Before the reset every record and update that came out must match the
model (a prefix of each channel's expected stream). After it: the registers read their reset
values (counters, coefficients and modes 0, the staging registers as specified), every
channel's state is invalid, no parameter set is pending, and after the host programs the engine
again the next epochs are initialization epochs and everything matches the model again, as from
a fresh start.
"""

import pyuvm
from cocotb.triggers import FallingEdge, Timer

from acg_model import loop
from env.lane.lane_cfg import CORE_PERIOD_PS
from env.loop.loop_scoreboard import LoopScoreboard
from loop_random import random_params, random_sets
from loop_test_base import LoopTestBase


@pyuvm.test()
class LoopResetTrafficTest(LoopTestBase):
    SEED = 6
    UPD_STALL_PCT = 30
    REC_STALL_PCT = 50
    REC_SPACING = 4

    async def traffic(self, chans, rounds, idx):
        for _ in range(rounds):
            for c in chans:
                await self.push(self.random_epoch(c, idx[c], bits=self.rng.choice([16, 24, 31])),
                                self.random_lock())
                idx[c] += 1

    async def run_phase(self):
        self.raise_objection()
        await self.reset()
        rng = self.rng
        nb = self.cfg["num_bands"]
        chans = sorted(rng.sample(range(self.NC), min(12, self.NC)))
        sets_n = self.engine.loop_sets
        prm = {c: dict(random_params(rng, self.NF, nb, sets_n), enable=1) for c in chans}
        await self.program(random_sets(rng, sets_n), prm)
        # A deferred write that the reset must cancel (its pending mark is reset).
        await self.port.write_channel(chans[0], prm[chans[0]], (2,), loop.TIMING_EPOCH, 1 << 30)
        idx = {c: 0 for c in chans}
        await self.release()
        await self.traffic(chans, 3, idx)
        await self.drain()
        await self.traffic(chans, 2, idx)
        # Reset while the epochs are in the engine.
        await Timer(rng.randrange(5, 40) * CORE_PERIOD_PS, "ps")
        await FallingEdge(self.dut.clk)
        self.log.update()
        self.sb.check(self.log)
        taken = len(self.log.records)
        self.logger.info(f"reset after {taken} records of {self.pushed} epochs pushed")
        assert taken < self.pushed, "the reset came after the traffic had drained"
        self.dut.rst_ni.value = 0
        self.dut.release_i.value = 0
        await Timer(4 * CORE_PERIOD_PS, "ps")
        await FallingEdge(self.dut.clk)
        self.dut.rst_ni.value = 1
        await FallingEdge(self.dut.clk)
        # A fresh start: model reset, log read from here on.
        self.log.update()
        for name in ("epochs", "updates", "records"):
            setattr(self.log, name, [])
        self.engine.reset()
        self.regs.reset()
        self.sb = LoopScoreboard(self.engine, self.NL)
        self.pushed = 0
        regs = [loop.REG_LOOP_CMD_STATUS, *loop.STAGING, loop.REG_LOOP_EPOCHS,
                loop.REG_LOOP_UPDATES, loop.REG_LOOP_SWITCHES,
                *[loop.coef_reg(s, k) for s in range(sets_n) for k in range(loop.NUM_COEFS)],
                *[loop.mode_reg(s) for s in range(sets_n)]]
        for off in regs:
            await self.port.checked(off, False)
        await self.program(random_sets(rng, sets_n), prm)
        # The state RAM is not reset (only its valid flags are): RB0's valid bit and pending
        # mark are checked, the other words hold whatever the epochs cut by the reset left.
        for c in chans[:3]:
            await self.port.command(loop.cmd_word(loop.CMD_READ, c))
            rb0, err = await self.port.access(loop.REG_LOOP_RB, False)
            assert not err and rb0 & 1 == 0, f"channel {c}: state valid after the reset"
            assert (rb0 >> 8) & 1 == 0, f"channel {c}: a parameter set pending after the reset"
        await self.release()
        await self.traffic(chans, 3, idx)
        await self.drain()
        self.final()
        inits = sum(1 for _ep, _lk, out in self.sb.results[:len(chans)]
                    if out["trace"].get("init"))
        assert inits == len(chans), f"{inits} initialization epochs after the reset"
        self.drop_objection()
