"""Results DMA read-channel error log (unit page, "Read path"; registers page, "Read-channel
error log"): read bursts answered SLVERR or DECERR on some of their beats, while the epoch and
correlation-map rings write. Each failing burst reaches the read client beat by beat with the
memory's responses, pulses the error event once (the scoreboard counts one event per failing
burst and per ring stop, no more) and increments RD_ERR_COUNT; the first failing burst after a
clear sets RD_ERR_ADDR (the burst's 40-bit ARADDR, not the request's) and RD_ERR_RESP (its
first response not OKAY, with bit 8); later ones leave the log as it is until bit 8 is cleared
(W1C). A request split into three bursts with the error on its middle one logs that burst's
address. The rings keep running with every record matched."""

import pyuvm

from agents.axi_mem.axi_mem_cfg import profile
from env.regs import regmap as rm
from env.dma.dma_test_base import DESC_OFFSET, DmaTestBase
from env.dma.planned_error import PlannedError

# Address bits above the memory size, so that RD_ERR_ADDR_HI is checked too.
DESC = 0x5A_0000_0000 + DESC_OFFSET


@pyuvm.test()
class DmaReadErrorsTest(DmaTestBase):
    SEED = 2107
    MEM_CFG = profile("adversarial").replace(name="read_errors", read_error_beats="some")

    async def log(self) -> tuple[int, int, int]:
        lo = await self.regs.read(rm.RD_ERR_ADDR_LO)
        hi = await self.regs.read(rm.RD_ERR_ADDR_HI)
        resp = await self.regs.read(rm.RD_ERR_RESP)
        count = await self.regs.read(rm.RD_ERR_COUNT)
        return lo | (hi & 0xFF) << 32, resp, count

    async def answered(self, what: str) -> None:
        await self.wait_for(what, lambda: not self.reader.busy(), 40_000, step=16)
        await self.sleep_cycles(40)

    def expect_events(self, n: int) -> None:
        assert len(self.sb.error_events) == n, f"{len(self.sb.error_events)} error events " \
            f"after {n} failing read bursts"
        assert len(self.sb.read_errors) == n, f"the monitor saw {len(self.sb.read_errors)} " \
            f"failing read bursts, {n} planned"

    async def run_body(self):
        for r, size in ((rm.RING_EPOCH, 5), (rm.RING_MAP, 3)):
            await self.enable_ring(r, size_code=size)
        self.epoch.gap = 20
        self.reader.busy_prob = 0.2
        self.send_epochs(40)
        self.send_beat_records(rm.RING_MAP, 8, 1, 12)
        addr, resp, count = await self.log()
        assert resp == 0 and count == 0, f"RD_ERR_RESP {resp:#x}, RD_ERR_COUNT {count} " \
            f"after reset"
        # ---- A good read, then a failing one: logged ---------------------------------------
        self.mem.plan_error(PlannedError(resp=rm.RESP_SLVERR, id=rm.READ_ID, addr=DESC + 0x400,
                                         size=16 * 8, write=False))
        self.reader.request(DESC, 4)
        self.reader.request(DESC + 0x400, 8, resp=rm.RESP_SLVERR)
        await self.answered("first failing read")
        self.expect_events(1)
        addr, resp, count = await self.log()
        assert (addr, resp, count) == (DESC + 0x400, rm.RESP_SLVERR | rm.ERR_RESP_VALID, 1), \
            f"RD_ERR_ADDR {addr:#012x}, RD_ERR_RESP {resp:#x}, RD_ERR_COUNT {count} after a " \
            f"SLVERR read at {DESC + 0x400:#012x}"
        # ---- A second failing read: counted, the log keeps the first ------------------------
        self.mem.plan_error(PlannedError(resp=rm.RESP_DECERR, id=rm.READ_ID, addr=DESC + 0x800,
                                         size=16 * 8, write=False))
        self.reader.request(DESC + 0x800, 8, resp=rm.RESP_DECERR)
        await self.answered("second failing read")
        self.expect_events(2)
        addr, resp, count = await self.log()
        assert (addr, resp, count) == (DESC + 0x400, rm.RESP_SLVERR | rm.ERR_RESP_VALID, 2), \
            f"RD_ERR_ADDR {addr:#012x}, RD_ERR_RESP {resp:#x}, RD_ERR_COUNT {count}: the log " \
            f"must keep the first failing burst until cleared"
        # ---- Clear, then a request of three bursts failing on the middle one ---------------
        await self.regs.write(rm.RD_ERR_RESP, rm.ERR_RESP_VALID)
        _, resp, _ = await self.log()
        assert not resp & rm.ERR_RESP_VALID, f"RD_ERR_RESP {resp:#x} after the W1C clear"
        start = DESC + 0x1F80                  # 8 beats to the page end, then 16 and 16
        middle = start + 0x80
        self.mem.plan_error(PlannedError(resp=rm.RESP_DECERR, id=rm.READ_ID, addr=middle,
                                         size=16 * 16, write=False))
        self.reader.request(start, 40)
        await self.answered("split failing read")
        self.expect_events(3)
        addr, resp, count = await self.log()
        assert (addr, resp, count) == (middle, rm.RESP_DECERR | rm.ERR_RESP_VALID, 3), \
            f"RD_ERR_ADDR {addr:#012x}, RD_ERR_RESP {resp:#x}, RD_ERR_COUNT {count} after a " \
            f"DECERR on the burst at {middle:#012x}"
        # ---- Good reads leave the log and the count alone ----------------------------------
        for k in range(4):
            self.reader.request(DESC + 0x3000 + 0x100 * k, 1 + 5 * k)
        await self.answered("good reads")
        assert await self.log() == (middle, rm.RESP_DECERR | rm.ERR_RESP_VALID, 3)
        self.expect_events(3)
        # ---- The rings were not touched ----------------------------------------------------
        await self.drain()
        for r in (rm.RING_EPOCH, rm.RING_MAP):
            status = await self.regs.ring_read(r, rm.STATUS)
            assert status == rm.STATUS_RUNNING, f"{rm.RING_NAMES[r]} ring: RING_STATUS " \
                f"{status:#x} after read errors"
        await self.check_idle()
        await self.final_checks()
        assert self.reader.error_beats >= 3, f"{self.reader.error_beats} error beats delivered"
        self.report(f"read errors: 3 failing bursts logged and counted, "
                    f"{self.reader.error_beats} error beats delivered to the client, "
                    f"{self.reader.beats_checked} beats checked")
