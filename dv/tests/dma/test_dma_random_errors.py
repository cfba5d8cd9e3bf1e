"""Results DMA under random errors, at least 10,000 injected (requirements invariant: any AXI
error stops that ring, logs the address and raises an interrupt, and never corrupts another
ring; unit page, "Error stop", "When a record is dropped", "Read path"). The adversarial memory
answers SLVERR or DECERR on a random share of the write bursts of all three rings and of the
read bursts, with write responses reordered across IDs and read errors on some beats of a
burst; the inputs stay busy with short records (correlation-map and snapshot records of 1 to 3
beats, so many bursts per cycle) and short reads.

Checked all along: every RING_WR value (the harness's poller and every register read) exposes
only records whose beats all came back OKAY, and each newly exposed record is read at once and
matched bit for bit (the scoreboard); every read beat reaches the client with the memory's
response and, when OKAY, its data. Per stop (env/dma/dma_stop.py): the ring is stopped on error at
its run's first failing burst, logs that burst, the other rings still run, and RING_DROPPED grew
by exactly the records the run took and never exposed. At the end: every record is exposed or
counted (taken = exposed + RING_DROPPED growth, per ring), error events = stopped runs + failing
read bursts, RD_ERR_COUNT = failing read bursts, no burst without its response. Printed as
FIGURE lines: injected errors (target >= 10,000), records lost (neither exposed nor counted,
target 0), RING_WR values that exposed an unacknowledged record (target 0), ring stops without
an error of their own (target 0)."""

import json
import os
import random

import pyuvm

from agents.axi_mem.axi_mem_cfg import profile
from agents.axi_mem.latency import Latency
from env.regs import regmap as rm
from env.dma.dma_stop import RunTally, handle_stop, other_rings_running
from env.dma.dma_test_base import DESC_OFFSET, DmaTestBase

TARGET_ERRORS = 10_000
SIZES = {rm.RING_EPOCH: 4, rm.RING_MAP: 4, rm.RING_SNAP: 4}
BEAT_RECORD_BEATS = (1, 3)
READ_SPAN = 0x30000          # descriptor addresses DESC_OFFSET .. + READ_SPAN
LIMIT_CYCLES = 6_000_000     # core cycles of traffic, at most


@pyuvm.test()
class DmaRandomErrorsTest(DmaTestBase):
    SEED = 2114
    MEM_CFG = profile("adversarial").replace(
        name="random_errors", b_order="random", write_error_rate=0.2, read_error_rate=0.6,
        read_error_beats="some", b_latency=Latency(1, 24, tail_prob=0.05, tail_lo=60,
                                                    tail_hi=160),
        r_latency=Latency(1, 12), r_gap=Latency(0, 1),
        busy=(("aw", 0.1), ("w", 0.1), ("b", 0.05), ("ar", 0.1), ("r", 0.05)))
    WATCHDOG_CYCLES = LIMIT_CYCLES + 400_000
    DRAIN_CYCLES = 200_000

    def injected(self) -> int:
        return self.mem.plan.count()

    def feed(self, rng: random.Random) -> None:
        """Keep every input a few records ahead, and the read client a few requests."""
        if len(self.epoch.queue) < 4:
            self.send_epochs(4)
        for r, drv in ((rm.RING_MAP, self.map), (rm.RING_SNAP, self.snap)):
            if len(drv.queue) < 12:
                self.send_beat_records(r, 4, *BEAT_RECORD_BEATS)
        if len(self.reader.requests) < 4:
            for _ in range(4):
                addr = DESC_OFFSET + 16 * rng.randrange(READ_SPAN // 16)
                self.reader.request(addr, rng.choice((1, 1, 2, 4, 8, 17)))

    async def handle_stops(self) -> None:
        for r in SIZES:
            if self.sb.rings[r].stop_record is not None:
                try:
                    await other_rings_running(self, r)
                except AssertionError:
                    self.disturbed += 1
                    raise
                await handle_stop(self, r, SIZES[r], self.tally[r])

    async def check_read_log(self, seen: int) -> int:
        """RD_ERR_RESP logs one of the failing read bursts since the last clear; clear it."""
        resp = await self.regs.read(rm.RD_ERR_RESP)
        if resp & rm.ERR_RESP_VALID:
            lo = await self.regs.read(rm.RD_ERR_ADDR_LO)
            hi = await self.regs.read(rm.RD_ERR_ADDR_HI)
            addr = lo | (hi & 0xFF) << 32
            # Bursts the monitor saw just before the last clear may be logged after it.
            since = {(a, rsp) for a, rsp, _ in self.sb.read_errors[max(0, seen - 8):]}
            assert (addr, resp & 3) in since, f"RD_ERR_ADDR {addr:#012x} RD_ERR_RESP " \
                f"{resp:#x}: no such failing read burst since the last clear"
            self.log_checks += 1
        seen = len(self.sb.read_errors)
        await self.regs.write(rm.RD_ERR_RESP, rm.ERR_RESP_VALID)
        return seen

    async def run_body(self):
        rng = random.Random(self.SEED)
        self.tally = {r: RunTally() for r in SIZES}
        self.log_checks = 0
        self.disturbed = 0
        for r, size in SIZES.items():
            await self.enable_ring(r, size_code=size)
            self.sb.rd_lag[r] = 20
        # The epoch ring may fill while the host lags: such drops (no free slot) are counted
        # like the others, and the host finds them as records skipped.
        self.sb.rings[rm.RING_EPOCH].drop_ok = True
        self.epoch.gap = 2
        self.map.idle_prob = self.snap.idle_prob = 0.05
        self.reader.busy_prob = 0.1
        try:
            await self.traffic(rng)
            await self.settle()
            await self.check_idle()
            # The accounting first, then the end checks (error events last, in final_check).
            await self.totals()
            await self.final_checks()
        finally:
            self.figures()

    async def traffic(self, rng: random.Random) -> None:
        seen = 0
        next_log = 200
        cycles = 0
        while self.injected() < TARGET_ERRORS:
            self.feed(rng)
            await self.handle_stops()
            if len(self.sb.read_errors) >= next_log:
                seen = await self.check_read_log(seen)
                next_log = len(self.sb.read_errors) + 200
            await self.sleep_cycles(32)
            cycles += 32
            assert cycles < LIMIT_CYCLES, f"{self.injected()} errors injected in " \
                f"{LIMIT_CYCLES:,} core cycles"
        # No more errors from here on: the last runs drain cleanly.
        await self.mem.configure(self.mem_config.replace(write_error_rate=0.0,
                                                         read_error_rate=0.0))

    async def settle(self) -> None:
        """Until the inputs are empty, every stopped ring restarted and every burst answered."""
        for _ in range(400):
            await self.handle_stops()
            if not self.inputs_busy() and not any(self.sb.outstanding) and \
                    all(ring.stop_record is None for ring in self.sb.rings):
                break
            await self.sleep_cycles(100)
        await self.drain()
        await self.handle_stops()

    async def totals(self) -> None:
        for r in SIZES:
            ring = self.sb.rings[r]
            tally = self.tally[r]
            # The run still going at the end: every record it took is exposed.
            tally.runs += 1
            tally.taken += ring.accepted
            tally.exposed += ring.consumed
            dropped = await self.regs.ring_read(r, rm.DROPPED)
            tally.counted += dropped - ring.dropped_base
            assert tally.taken == tally.exposed + tally.counted, f"{ring.name} ring: " \
                f"{tally.taken} records taken, {tally.exposed} exposed, {tally.counted} counted " \
                f"in RING_DROPPED"
        count = await self.regs.read(rm.RD_ERR_COUNT)
        assert count == len(self.sb.read_errors), f"RD_ERR_COUNT = {count}, the monitor saw " \
            f"{len(self.sb.read_errors)} failing read bursts"

    def trace(self) -> None:
        """ACG_DV_TRACE=1 in the environment writes the error causes and events (times in ps)
        to error_trace.json in the run folder, for debugging a failure."""
        if os.environ.get("ACG_DV_TRACE"):
            with open("error_trace.json", "w") as out:
                json.dump({"core_ps": self.core_ps, "sources": self.sb.error_sources,
                           "events": self.sb.error_event_ps}, out)

    def figures(self) -> None:
        self.trace()
        lost = sum(abs(t.taken - t.exposed - t.counted) for t in self.tally.values())
        unacked = sum(1 for e in self.sb.errors if "have not all been acknowledged" in e)
        disturbed = self.disturbed
        suffix = "" if self.cfg_name == "handset" else "_w"
        writes = self.mem.plan.count(True)
        reads = self.mem.plan.count(False)
        for r in SIZES:
            t = self.tally[r]
            self.report(f"random errors, {rm.RING_NAMES[r]} ring: {t.stops} stops in {t.runs} "
                        f"runs, {t.taken} records taken, {t.exposed} exposed and matched, "
                        f"{t.counted} counted in RING_DROPPED, {t.refusals} enables refused "
                        f"while draining")
        self.report(f"random errors: {writes} write and {reads} read errors injected, "
                    f"{len(self.sb.read_errors)} failing read bursts seen, "
                    f"{len(self.sb.error_events)} error events, {self.log_checks} read-error "
                    f"log checks, {self.reader.beats_checked} read beats checked; memory "
                    f"{self.mem.summary()}")
        self.report(f"FIGURE dma_random_errors_injected{suffix} {writes + reads} errors "
                    f"target >={TARGET_ERRORS}")
        self.report(f"FIGURE dma_random_errors_lost{suffix} {lost} records target ==0")
        self.report(f"FIGURE dma_random_errors_unacked_exposed{suffix} {unacked} indices "
                    f"target ==0")
        self.report(f"FIGURE dma_random_errors_other_ring_stops{suffix} {disturbed} stops "
                    f"target ==0")
