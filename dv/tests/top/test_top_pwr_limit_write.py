"""acg_top: PWR_DRAIN_LIMIT written during a drain (power control unit page, "Quiesce
sequence", the drain counter: the limit is compared as the register was at the request, a write
during a drain applies from the next request; registers page, "Power control (0x07000)"), on
the tracking scenario of PwrTrackBase (four channels running, loops open, every epoch record
compared with the model), the Q-Channel checker bound and the design's assertions compiled in.

The page gives no lower bound on the time the channels take to park, so each drain that must
last is given a known minimum length by a snapshot of band 0 whose window ends FUTURE_SAMPLES
band samples after the writer at the arm: a quiesce waits for a snapshot waiting for a future
start (snapshot unit page, "Statuses"), so that drain cannot be complete before the writer has
passed the window, at least MIN_DRAIN_CYCLES core cycles after the request.

* request 1, limit LIMIT_1 (below the drain's minimum length) at the request: during the drain
  software writes 1 (below the running count), then RAISED (above the drain's length). The
  request is denied with DenyLimit when the counter reaches LIMIT_1: PWR_DRAIN_CYCLES LIMIT_1
  to LIMIT_1 + 2, the answer no earlier than LIMIT_1 core cycles after the request; the channels
  run on after the withdrawal;
* request 2, the raised limit in force: during the drain software writes 0 (below the running
  count). The drain completes within RAISED: accepted, PWR_DRAIN_CYCLES above LIMIT_1 and at
  most RAISED;
* request 3, the 0 written during the second drain in force: denied with DenyLimit (PWR_STATUS
  [5:4] = 3; the block idle, so no blocking reason), PWR_DRAIN_CYCLES at most 2.
"""

import cocotb
import pyuvm

from acg_model import snap as sm
from env.pwr import pwr_regmap as pr
from env.pwr.pwr_track_base import CHAN_RUNNING, PwrTrackBase
from env.regs import regmap as rm
from env.snap import snap_regmap as sr

SNAP_RING_BASE = 0x0090_0000
SNAP_RING_SIZE = 6
SNAP_LEN = 8
FUTURE_SAMPLES = 400
LIMIT_1 = 2000
LOWERED_1 = 1
LOWERED_2 = 0
# Written before the counter reaches LIMIT_1; the reads around each write show it landed in the
# drain (PWR_STATUS draining).
WRITE_LOW_AT = 250
WRITE_HIGH_AT = 500
DENY_SLACK = 2


@pyuvm.test()
class TopPwrLimitWriteTest(PwrTrackBase):
    """PWR_DRAIN_LIMIT lowered and raised during a drain; the next request takes the new one."""

    EPOCHS = 8

    async def run_body(self):
        await self.start()
        self.raised = 4 * self.epoch_cycles
        regs = self.env.regs
        await regs.write(rm.reg(rm.RING_SNAP, rm.BASE_LO), SNAP_RING_BASE)
        await regs.write(rm.reg(rm.RING_SNAP, rm.BASE_HI), 0)
        await regs.write(rm.reg(rm.RING_SNAP, rm.CTRL), rm.ctrl_value(SNAP_RING_SIZE, 1))
        await self.request_1()
        await self.request_2()
        await self.request_3()
        await self.play
        await self.drain()

    @property
    def min_drain_cycles(self) -> int:
        """Core cycles the drain lasts at least: the window's end is FUTURE_SAMPLES band samples
        after the writer at the arm, the request follows the arm."""
        return FUTURE_SAMPLES * self.tb_cfg.rf_ps[0] // self.tb_cfg.core_ps

    async def arm_future(self, what: str) -> None:
        regs = self.env.regs
        wr = await regs.read48(rm.band_reg(0, rm.WR_IDX_LO))
        await regs.write(sr.SNAP_CFG, sr.cfg_value(0, False))
        await regs.write(sr.SNAP_LEN, SNAP_LEN)
        await regs.write(sr.SNAP_START_LO, (wr + FUTURE_SAMPLES - SNAP_LEN) & 0xFFFF_FFFF)
        await regs.write(sr.SNAP_START_HI, (wr + FUTURE_SAMPLES - SNAP_LEN) >> 32)
        await regs.write(sr.SNAP_CMD, sr.CMD_ARM)
        status = await regs.read(sr.SNAP_STATUS)
        assert status & (sm.ST_BUSY | sm.ST_WAITING) == sm.ST_BUSY | sm.ST_WAITING, \
            f"{what}: SNAP_STATUS {status:#x}, the snapshot is not waiting for its window"

    async def wait_snap_end(self) -> None:
        await self.env.regs.poll(sr.SNAP_STATUS, sm.ST_BUSY, 0, timeout_ns=400_000)

    async def write_in_drain(self, at: int, value: int, what: str) -> None:
        """At core cycle `at` of the request (about), write PWR_DRAIN_LIMIT with the device
        draining before and after the write."""
        regs = self.env.regs
        await self.core_cycles(at)
        before = await regs.read(pr.PWR_STATUS)
        await regs.write(pr.PWR_DRAIN_LIMIT, value)
        after = await regs.read(pr.PWR_STATUS)
        assert before & pr.ST_DRAINING and after & pr.ST_DRAINING and \
            pr.state(after) in (pr.PWR_DRAIN, pr.PWR_FLUSH), \
            f"{what}: PWR_STATUS {before:#x} before and {after:#x} (state {pr.state(after)}, " \
            f"deny reason {pr.deny_reason(after)}) after the write of {value}: the drain ended " \
            "around the write"
        got = await regs.read(pr.PWR_DRAIN_LIMIT)
        assert got == value, f"{what}: PWR_DRAIN_LIMIT reads {got:#x} after writing {value:#x}"

    async def request_1(self):
        what = "request 1"
        regs = self.env.regs
        assert LIMIT_1 < self.min_drain_cycles, \
            f"{what}: limit {LIMIT_1} not below the drain's {self.min_drain_cycles} cycles"
        await regs.write(pr.PWR_DRAIN_LIMIT, LIMIT_1)
        await self.arm_future(what)
        task = cocotb.start_soon(self.qch.request(self.raised + 64))
        await self.write_in_drain(WRITE_LOW_AT, LOWERED_1, what)
        await self.write_in_drain(WRITE_HIGH_AT - WRITE_LOW_AT, self.raised, what)
        answer, cycles = await task
        st = await regs.read(pr.PWR_STATUS)
        drained = await regs.read(pr.PWR_DRAIN_CYCLES)
        assert answer == "denied", f"{what}: request {answer} after {cycles} core cycles " \
            f"(PWR_STATUS {st:#x}, PWR_DRAIN_CYCLES {drained}); limit {LIMIT_1} at the request"
        await self.qch.check_status(pr.PWR_DENIED, pr.DENY_LIMIT, pr.ST_DENIED, what)
        assert LIMIT_1 <= drained <= LIMIT_1 + DENY_SLACK, \
            f"{what}: PWR_DRAIN_CYCLES {drained}, the limit at the request {LIMIT_1}"
        assert cycles >= LIMIT_1, f"{what}: denied {cycles} core cycles after the request, " \
            f"before the limit {LIMIT_1} at the request"
        await self.qch.withdraw()
        await self.qch.check_status(pr.PWR_RUN, pr.DENY_LIMIT, 0, f"{what}, Q_RUN")
        for t in self.tracks:
            state = await self.host.chan_state(t.chan)
            assert state == CHAN_RUNNING, f"{what}: channel {t.chan} in state {state} after " \
                "the deny"
        self.report(f"{what}: limit {LIMIT_1} at the request, {LOWERED_1} then {self.raised} "
                    f"written in the drain: denied after {cycles} core cycles, "
                    f"PWR_DRAIN_CYCLES {drained}")
        await self.wait_snap_end()

    async def request_2(self):
        what = "request 2"
        regs = self.env.regs
        await self.arm_future(what)
        task = cocotb.start_soon(self.qch.request(self.raised + 64))
        await self.write_in_drain(WRITE_LOW_AT, LOWERED_2, what)
        answer, cycles = await task
        st = await regs.read(pr.PWR_STATUS)
        drained = await regs.read(pr.PWR_DRAIN_CYCLES)
        assert answer == "accepted", f"{what}: request {answer} after {cycles} core cycles " \
            f"(PWR_STATUS {st:#x}, PWR_DRAIN_CYCLES {drained}); limit {self.raised} at the " \
            "request"
        await self.qch.check_status(pr.PWR_STOPPED, pr.DENY_NONE, pr.ST_ACCEPTED, what)
        assert LIMIT_1 < drained <= self.raised, \
            f"{what}: PWR_DRAIN_CYCLES {drained}, limit {self.raised} at the request"
        status = await regs.read(sr.SNAP_STATUS)
        assert not status & sm.ST_BUSY, f"{what}: SNAP_STATUS {status:#x} after the accept"
        await self.qch.withdraw()
        self.report(f"{what}: limit {self.raised} at the request, {LOWERED_2} written in the "
                    f"drain: accepted after {cycles} core cycles, PWR_DRAIN_CYCLES {drained}")

    async def request_3(self):
        what = "request 3"
        regs = self.env.regs
        await self.core_cycles(16)
        answer, cycles = await self.qch.request(64)
        assert answer == "denied", f"{what}: request {answer}; limit {LOWERED_2} at the request"
        await self.qch.check_status(pr.PWR_DENIED, pr.DENY_LIMIT, pr.ST_DENIED, what)
        drained = await regs.read(pr.PWR_DRAIN_CYCLES)
        assert drained <= DENY_SLACK, f"{what}: PWR_DRAIN_CYCLES {drained}, limit {LOWERED_2}"
        await self.qch.withdraw()
        self.report(f"{what}: limit {LOWERED_2} at the request: denied after {cycles} core "
                    f"cycles with DenyLimit, PWR_DRAIN_CYCLES {drained}")
