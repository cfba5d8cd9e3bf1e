"""acg_lock: reset under traffic. Channels of every lane run locked signals; reset is asserted
while epochs are queued at the lanes, in the unit's pipeline and in its epoch buffer behind a
stalled output. Checked: the outputs before the reset bit-exact against the model; after it
every register reads its reset value (LOCK_STAT, LOCK_CHG, LOCK_IEN, LOCK_EPOCHS 0, the
staging registers and global parameters), idle_o is high, and the channels' epochs carry
lock = 0 until they are written again (the parameters-written flags are reset); after
re-programming, the outputs match the model from a restart on. Twice, the second time with the
reset in the middle of a register command."""

import pyuvm
from cocotb.triggers import FallingEdge

from acg_model import lock
from lock_test_base import LockTestBase

N = 300


@pyuvm.test()
class LockResetTrafficTest(LockTestBase):
    SEED = 111
    OUT_STALL_PCT = 60

    async def run_phase(self):
        self.raise_objection()
        await self.start()
        chans = sorted({c % self.NC for c in (0, 1, 2, 3, 6, 9)})
        sigs = {c: self.signal(3 * N, cn0_dbhz=42.0, bit_offset=c % 20) for c in chans}
        for rnd in range(2):
            for c in chans:
                await self.program(c, **self.params(sigs[c]))
            await self.regs.checked(lock.REG_LOCK_IEN, True, 0xFF)
            await self.send_channels([sigs[c].epochs(c, gen=rnd, last_idx=N) for c in chans],
                                     wait=False)
            for _ in range(50 + 37 * rnd):
                await FallingEdge(self.dut.clk)
            if rnd:
                await self.regs.access(lock.REG_LOCK_CMD, True, lock.CMD_RESET << 8 | chans[0])
            await self.reset_pulse()
            for off in (*lock.STAGING, *lock.GLOBAL_RESET, lock.REG_LOCK_CMD_STATUS,
                        lock.REG_LOCK_EPOCHS, lock.REG_LOCK_STAT, lock.REG_LOCK_CHG,
                        lock.REG_LOCK_IEN):
                await self.regs.checked(off, False)
            for _ in range(4):
                await FallingEdge(self.dut.clk)
            assert int(self.dut.idle_o.value), "idle_o low after reset"
            await self.send_channels([sigs[c].epochs(c, gen=rnd, first_idx=N, last_idx=N + 20)
                                      for c in chans])
            for c in chans:
                assert all(lk == lock.zero_info() for _, lk in self.outputs(c)[-20:]), \
                    f"channel {c}: lock fields not 0 before it is written again"
            for c in chans:
                await self.program(c, **self.params(sigs[c]))
            await self.send_channels([sigs[c].epochs(c, gen=rnd, first_idx=N + 20,
                                                     last_idx=3 * N) for c in chans])
        self.final()
        self.drop_objection()
