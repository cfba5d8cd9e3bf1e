"""Results DMA, DECERR: the correlation-map ring's third write burst answers DECERR while the
epoch and snapshot rings carry traffic (see env/dma/dma_error_case.py for every check), and a
read-client request answers DECERR on every beat, which the client must receive with that
response while the rings are unaffected."""

import pyuvm

from env.regs import regmap as rm
from env.dma.dma_error_case import error_stop
from env.dma.dma_test_base import DESC_OFFSET, DmaTestBase
from env.dma.planned_error import PlannedError


@pyuvm.test()
class DmaDecerrTest(DmaTestBase):
    SEED = 909

    async def run_body(self):
        text = await error_stop(self, rm.RING_MAP, rm.RESP_DECERR, skip=2)
        # A read error reaches the read client with its response.
        self.mem.plan_error(PlannedError(resp=rm.RESP_DECERR, id=rm.READ_ID,
                                         addr=DESC_OFFSET + 0x400, size=64, write=False))
        self.reader.request(DESC_OFFSET, 4)
        self.reader.request(DESC_OFFSET + 0x400, 4, resp=rm.RESP_DECERR)
        self.reader.request(DESC_OFFSET + 0x800, 4)
        await self.wait_for("read requests answered", lambda: not self.reader.busy(), 20_000)
        errors = [g for g in self.mem.given if not g.write]
        assert len(errors) == 1, f"{len(errors)} read errors given"
        await self.final_checks()
        self.report(f"decerr: {text}; read DECERR delivered to the client")
