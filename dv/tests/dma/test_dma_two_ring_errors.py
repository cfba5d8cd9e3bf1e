"""Results DMA, two rings erroring at once (unit page, "Error stop": an error stops only its own
ring): the memory withholds every write response while the epoch and correlation-map rings
issue a few bursts, with the next burst of each planned to fail (SLVERR for the epoch ring,
DECERR for the map ring); the snapshot ring writes alongside. Released together, the two error
responses reach the DMA within a few bus cycles of each other (at most 64), amid the other
responses in random order.
Both rings must stop with RING_WR at their own failing record and their own burst logged, two
error events follow, the snapshot ring keeps running with every record, and each stopped run's
lost records are counted exactly; both rings then run again and match the model."""

import itertools

import pyuvm

from agents.axi_mem.axi_mem_cfg import profile
from agents.axi_mem.latency import Latency
from env.regs import regmap as rm
from env.dma.dma_stop import RunTally, check_stopped, close_run, quiesce, restart
from env.dma.dma_test_base import DmaTestBase
from env.dma.planned_error import PlannedError

SIZES = {rm.RING_EPOCH: 5, rm.RING_MAP: 3, rm.RING_SNAP: 3}
PAIR = {rm.RING_EPOCH: rm.RESP_SLVERR, rm.RING_MAP: rm.RESP_DECERR}
WINDOW = 64  # bus cycles between the two error responses, at most


@pyuvm.test()
class DmaTwoRingErrorsTest(DmaTestBase):
    SEED = 2113
    MEM_CFG = profile("b_reorder").replace(name="two_ring_errors", b_order="random",
                                           b_latency=Latency(1, 8))

    def traffic(self, epochs=24, beat_records=6):
        self.send_epochs(epochs)
        for r in (rm.RING_MAP, rm.RING_SNAP):
            self.send_beat_records(r, beat_records, 1, 16)

    async def run_body(self):
        for r, size in SIZES.items():
            await self.enable_ring(r, size_code=size)
            self.sb.rd_lag[r] = 30
        self.epoch.gap = 10
        self.traffic()
        await self.drain(limit_cycles=100_000)
        # ---- Responses withheld; the next burst of the two rings fails --------------------
        self.mem.set_pause("b", itertools.repeat(True))
        for r, resp in PAIR.items():
            self.mem.plan_error(PlannedError(resp=resp, id=r, count=1))
        # A few records per ring, so that few responses are held and their release is short.
        self.traffic(epochs=3, beat_records=2)
        await self.wait_for("bursts of every ring waiting for their responses",
                            lambda: not self.inputs_busy() and
                            all(self.sb.outstanding[r] for r in SIZES), 50_000, step=16)
        await self.sleep_cycles(200)
        self.mem.set_pause("b", None)
        await self.wait_for("two error events", lambda: len(self.sb.error_events) >= 2,
                            50_000, step=16)
        errors = [(bid, cycle) for bid, resp, cycle, _ in self.sb.b_log if resp]
        assert sorted(bid for bid, _ in errors) == sorted(PAIR), f"error responses {errors}"
        gap = abs(errors[0][1] - errors[1][1])
        assert gap <= WINDOW, f"the two error responses came {gap} bus cycles apart"
        # ---- Both stopped on their own burst, the third ring untouched ---------------------
        tally = {r: RunTally() for r in PAIR}
        for r in PAIR:
            await quiesce(self, r)
        for r in PAIR:
            await check_stopped(self, r)
        status = await self.regs.ring_read(rm.RING_SNAP, rm.STATUS)
        assert status == rm.STATUS_RUNNING, f"snapshot ring: RING_STATUS {status:#x}"
        await self.sleep_cycles(200)
        assert len(self.sb.error_events) == 2, f"{len(self.sb.error_events)} error events"
        for r in PAIR:
            ring = self.sb.rings[r]
            missing = ring.accepted - ring.stop_record
            close_run(self, r, tally[r], ring.stop_record)
            await restart(self, r, SIZES[r], tally[r], missing=missing)
        await self.drain(rings=[rm.RING_SNAP], limit_cycles=100_000)
        # ---- Both run again ----------------------------------------------------------------
        self.traffic()
        await self.drain(limit_cycles=100_000)
        await self.check_idle()
        await self.final_checks()
        self.report(f"two ring errors: error responses {gap} bus cycles apart, both rings "
                    f"stopped on their own burst and restarted, records lost and counted "
                    f"{[t.missing for t in tally.values()]}, snapshot ring "
                    f"{self.sb.rings[rm.RING_SNAP].consumed} records intact")
