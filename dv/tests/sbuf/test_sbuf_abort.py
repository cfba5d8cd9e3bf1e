"""acg_sbuf abort: a long burst is aborted in the middle; at most a few of its responses may
still arrive, all with its tag, and the next burst (another tag) is then delivered complete and
correct on the same port."""

import pyuvm
from cocotb.triggers import ClockCycles

from env.sbuf.sbuf_test_base import SbufTestBase
from env.sbuf.sbuf_driver import ABORT_TAIL_MAX


@pyuvm.test()
class SbufAbortTest(SbufTestBase):
    """Abort in the middle of a 256-group burst, on every port in turn."""

    WATCHDOG_CYCLES = 400_000
    SEED = 7

    async def run_body(self):
        self.drv.interval = 1
        self.drv.start_band()
        self.drv.queue_words(self.random_words(self.cfg["sbuf_words"]))
        await self.wait_written(self.cfg["sbuf_words"])
        for p in range(self.num_ports):
            state = self.drv.ports[p]
            state.ready_busy = 0.2
            before = state.checked.total()
            self.drv.request(p, 3 + 100 * p, 256, 1)
            await ClockCycles(self.dut.clk_o, 60)
            assert state.in_flight, f"port {p}: burst finished before the abort"
            self.drv.abort(p)
            await ClockCycles(self.dut.clk_o, 2)
            self.drv.request(p, 1000 + 7 * p, 40, 2)
            await self.wait_idle([p])
            got = state.checked.total() - before
            assert got < 256 + 40, f"port {p}: the aborted burst ran to its end ({got} groups)"
            assert state.dropped <= ABORT_TAIL_MAX
        self.drv.stop_band()
