"""Scoreboard of the results-DMA tests.

It takes the AXI4 handshakes from the memory agent's monitor (axi_export) and the register
accesses from the register agent's monitor (reg_export). It pairs every AW with its B per AXI
ID (in order, as AXI4 requires for one ID), keeps a RingState per ring (address order, burst
rules, acknowledged records, the host read index), and checks the ordering rule on every
RING_WR value seen, by the harness's poller or by a register read: RING_WR may expose a record
only after the B responses of all its beats came back OKAY. It counts the error events the
specification allows (one per ring run stopped by a write error, one per read burst with a
beat not OKAY) and keeps the read bursts that failed for the tests' read-error log checks. As
the host, it reads each newly exposed record from memory at once, matches it bit for bit with
the record offered at the input, and releases it by writing RING_RD (rd_mode "follow"), or
keeps RING_RD where the test holds it ("hold").

At the end (final_check) every burst has its response, every ring has exposed and the host
has matched what the test expects, and every byte of memory that no burst addressed still
holds the random background.
"""

from __future__ import annotations

import collections
import random

import cocotb
import numpy as np
import pyuvm
from cocotb.simtime import get_sim_time
from cocotb.triggers import Event, Timer

from env.regs import regmap as rm
from env.dma.axi_addr import AxiAddr
from env.dma.dma_ring_state import RingState, burst_violations
from sim.callback_subscriber import CallbackSubscriber


class DmaScoreboard(pyuvm.uvm_component):
    """ConfigDB: "dut", "dma_cfg" (configuration dict), "mem" (DmaMem), "regs" (DmaRegPort),
    "seed"."""

    def build_phase(self):
        cdb = pyuvm.ConfigDB()
        self.dut = cdb.get(self, "", "dut")
        self.cfg = cdb.get(self, "", "dma_cfg")
        self.mem = cdb.get(self, "", "mem")
        self.regs = cdb.get(self, "", "regs")
        self.rng = random.Random(cdb.get(self, "", "seed") ^ 0xB0A2D)
        self.rings = [RingState(r, self.cfg) for r in range(rm.NUM_RINGS)]
        self.outstanding = [collections.deque() for _ in range(4)]
        self.errors: list[str] = []
        self.aw_log: list[tuple] = []     # (ring, addr, beats, bus cycle)
        self.b_log: list[tuple] = []      # (id, resp, bus cycle, ps)
        self.ar_log: list = []            # AxiAddr
        self.event_log: list[tuple] = []  # (ring, core cycle, ps)
        self.wr_log: list[tuple] = []     # (ring, RING_WR value, ps, where) of every check
        self.error_events: list[int] = []
        self.write_stops = 0              # ring runs stopped by a write error
        self.read_errors: list[tuple] = []  # (ARADDR, first response not OKAY, bus cycle)
        self.error_sources: list[tuple] = []  # (ps, what) of every cause of an error event
        self.error_event_ps: list[int] = []
        self.r_open = collections.deque()  # read bursts without their last beat: [AR, resp]
        self.r_beats = 0
        self.w_beats = 0
        self.w_cycles: list[int] = []     # bus cycle of every W beat
        self.in_flight = [0] * 4          # write bursts per ID between AW and B
        self.leftover_until = -1          # bus cycle up to which a disabled ring may issue
        self.leftovers = 0
        self.max_in_flight = [0] * 4
        self.max_in_flight_all = 0
        self.max_reads_open = 0
        self.written_beats: set[int] = set()
        self.rd_mode = ["follow"] * rm.NUM_RINGS
        self.rd_lag = [0] * rm.NUM_RINGS   # most core cycles the host waits before RD
        self._rd_target = [0] * rm.NUM_RINGS
        self._rd_event = [Event() for _ in range(rm.NUM_RINGS)]
        self.core_ps = cdb.get(self, "", "core_period_ps")
        self.axi_export = CallbackSubscriber("axi_export", self, self._on_xfer)
        self.reg_export = CallbackSubscriber("reg_export", self, self._on_reg)

    async def run_phase(self):
        for r in range(rm.NUM_RINGS):
            cocotb.start_soon(self._rd_writer(r))

    # ---- Failure ---------------------------------------------------------------------------
    def fail(self, message: str) -> None:
        self.errors.append(message)
        self.logger.error(message)
        raise AssertionError(message)

    def _collect(self, ring: RingState) -> None:
        if ring.errors:
            message = ring.errors[0]
            ring.errors.clear()
            self.fail(message)

    # ---- AXI -------------------------------------------------------------------------------
    def _on_xfer(self, item) -> None:
        kind = item.kind
        if kind in ("aw", "ar"):
            ax = AxiAddr(item.id, item.addr, item.len, item.size, item.burst, item.lock,
                         item.cache, item.prot, item.qos)
            if kind == "aw":
                self.on_aw(ax, item.cycle)
            else:
                self.on_ar(ax, item.cycle)
        elif kind == "w":
            self.on_w(bool(item.last), item.strb, item.cycle)
        elif kind == "b":
            self.on_b(item.id, item.resp, item.cycle)
        else:
            self.on_r(item.id, item.resp, bool(item.last), item.cycle)

    def _on_reg(self, item) -> None:
        """A register access seen by the register agent's monitor: RING_WR reads are checked."""
        offset = item.addr - rm.RING_WINDOW
        if not item.write and not item.error and 0 <= offset < rm.NUM_RINGS * rm.RING_STRIDE \
                and offset % rm.RING_STRIDE == rm.WR:
            self.on_wr_read(offset // rm.RING_STRIDE, item.rdata)

    def on_aw(self, aw, cycle: int) -> None:
        if aw.id >= rm.NUM_RINGS:
            self.fail(f"write burst with AXI ID {aw.id} at {aw.addr:#012x}: IDs 0..2 write the "
                      f"rings")
        if int(self.dut.idle_o.value):
            self.fail(f"idle_o high while the burst at {aw.addr:#012x} is in flight")
        ring = self.rings[aw.id]
        if not ring.enabled and cycle <= self.leftover_until:
            # A burst the bus side had loaded before it saw a core reset (unit page, "Core
            # reset alone"): its beats go out and its B is taken; nothing of it is exposed.
            burst = None
            self.leftovers += 1
        else:
            burst = ring.on_aw(aw, cycle)
            self._collect(ring)
        self.outstanding[aw.id].append(burst)
        self.in_flight[aw.id] += 1
        self.max_in_flight[aw.id] = max(self.max_in_flight[aw.id], self.in_flight[aw.id])
        self.max_in_flight_all = max(self.max_in_flight_all, sum(self.in_flight))
        self.aw_log.append((aw.id, aw.addr, aw.beats, cycle))
        for beat in range(aw.beats):
            self.written_beats.add(((aw.addr + 16 * beat) % self.mem.size) // 16)

    def on_w(self, last: bool, strb: int, cycle: int) -> None:
        self.w_beats += 1
        self.w_cycles.append(cycle)
        if strb != (1 << rm.BEAT_BYTES) - 1:
            self.fail(f"W beat with WSTRB {strb:#06x} at bus cycle {cycle}: beats are full width")

    def on_b(self, bid: int, resp: int, cycle: int) -> None:
        self.b_log.append((bid, resp, cycle, get_sim_time("ps")))
        if bid >= rm.NUM_RINGS or not self.outstanding[bid]:
            self.fail(f"B with ID {bid} at bus cycle {cycle} and no write burst of that ID open")
        burst = self.outstanding[bid].popleft()
        self.in_flight[bid] -= 1
        if burst is not None:
            ring = self.rings[bid]
            stopped = ring.stop_record is not None
            ring.on_b(burst, resp, cycle)
            if not stopped and ring.stop_record is not None:
                self.write_stops += 1
                self.error_sources.append((get_sim_time("ps"), f"{ring.name} ring stopped by "
                                           f"{resp} on the burst at {burst.addr:#012x}, B at "
                                           f"bus cycle {cycle}"))
            self._collect(ring)

    def on_ar(self, ar, cycle: int) -> None:
        bad = burst_violations(ar, "AR")
        if ar.id != rm.READ_ID:
            bad.append(f"ARID {ar.id}")
        if bad:
            self.fail(f"read burst at {ar.addr:#012x}: " + ", ".join(bad))
        self.ar_log.append(ar)
        self.r_open.append([ar, rm.RESP_OKAY])
        self.max_reads_open = max(self.max_reads_open, len(self.r_open))

    def on_r(self, rid: int, resp: int, last: bool, cycle: int) -> None:
        """R beats of the one read ID come in AR order; a burst with a beat not OKAY is a read
        error, reported once at its last beat with its first response not OKAY."""
        self.r_beats += 1
        if rid != rm.READ_ID or not self.r_open:
            self.fail(f"R beat with ID {rid} at bus cycle {cycle} and no read burst of that ID "
                      f"open")
        entry = self.r_open[0]
        if resp != rm.RESP_OKAY and entry[1] == rm.RESP_OKAY:
            entry[1] = resp
        if last:
            self.r_open.popleft()
            if entry[1] != rm.RESP_OKAY:
                self.read_errors.append((entry[0].addr, entry[1], cycle))
                self.error_sources.append((get_sim_time("ps"), f"read burst at "
                                           f"{entry[0].addr:#012x} answered {entry[1]}, RLAST "
                                           f"at bus cycle {cycle}"))

    # ---- Write index and events ------------------------------------------------------------
    def on_wr_poll(self, r: int, value: int, cycle: int) -> None:
        ring = self.rings[r]
        if not ring.enabled or not self.regs.polling(r):
            return
        self._observe(ring, value, f"poll at core cycle {cycle}")

    def on_wr_read(self, r: int, value: int) -> None:
        ring = self.rings[r]
        if ring.enabled:
            self._observe(ring, value, "register read")

    def _observe(self, ring: RingState, value: int, where: str) -> None:
        self.wr_log.append((ring.ring, value, get_sim_time("ps"), where))
        ring.max_unread = max(ring.max_unread, value - ring.rd_acked)
        ring.check_wr(value, where)
        self._collect(ring)
        if value > ring.consumed:
            ring.consume(value, self.mem)
            self._collect(ring)
            if self.rd_mode[ring.ring] == "follow":
                self._rd_target[ring.ring] = ring.consumed
                self._rd_event[ring.ring].set()

    async def _rd_writer(self, r: int):
        """The host's RING_RD writes: the newest consumed index, after a random lag."""
        while True:
            await self._rd_event[r].wait()
            self._rd_event[r].clear()
            lag = self.rng.randint(0, self.rd_lag[r]) if self.rd_lag[r] else 0
            if lag:
                await Timer(lag * self.core_ps, "ps")
            ring = self.rings[r]
            target = self._rd_target[r]
            if ring.enabled and self.rd_mode[r] == "follow" and target > ring.rd:
                gen = ring.gen
                ring.rd = target
                await self.regs.ring_write(r, rm.RD, target)
                if gen != ring.gen:
                    continue
                ring.rd_acked = target

    def set_rd(self, r: int, value: int) -> None:
        """The test moves RING_RD itself (call before writing the register)."""
        self.rings[r].rd = value

    def on_ring_event(self, r: int, cycle: int) -> None:
        self.event_log.append((r, cycle, get_sim_time("ps")))
        ring = self.rings[r]
        if ring.enabled:
            ring.on_event()
            self._collect(ring)

    def error_events_allowed(self) -> int:
        """One event per ring run stopped by a write error, one per failing read burst (unit
        page, "Error stop" and "Read path")."""
        return self.write_stops + len(self.read_errors)

    def on_error_event(self, cycle: int) -> None:
        self.error_events.append(cycle)
        self.error_event_ps.append(get_sim_time("ps"))
        allowed = self.error_events_allowed()
        if len(self.error_events) > allowed:
            self.fail(f"error event {len(self.error_events)} at core cycle {cycle} with only "
                      f"{self.write_stops} ring runs stopped by a write error and "
                      f"{len(self.read_errors)} read bursts failed")

    # ---- Configuration from the test ---------------------------------------------------------
    def ring_enabled(self, r: int, base: int, size_code: int, count: int, timeout: int) -> None:
        self.rings[r].enable(base, size_code, count, timeout)

    def ring_disabled(self, r: int) -> None:
        self.rings[r].enabled = False

    def design_reset(self) -> None:
        """Both domains were reset: rings disabled, bursts in flight forgotten."""
        for ring in self.rings:
            ring.reset()
        self.bus_reset()

    def core_reset(self, until_cycle: int) -> None:
        """The core side alone was reset: write bursts the bus side had loaded may still be
        issued until bus cycle until_cycle (they are counted in `leftovers`)."""
        self.leftover_until = until_cycle

    def bus_reset(self) -> None:
        """The bus domain (and the interconnect) was reset: the bursts in flight are gone."""
        for queue in self.outstanding:
            queue.clear()
        self.r_open.clear()
        self.in_flight = [0] * 4

    # ---- End of test ---------------------------------------------------------------------------
    def final_check(self) -> None:
        for bid, queue in enumerate(self.outstanding):
            if queue:
                self.fail(f"{len(queue)} write bursts of ID {bid} never got their B response")
        if self.r_open:
            self.fail(f"{len(self.r_open)} read bursts never got their last R beat")
        if len(self.error_events) != self.error_events_allowed():
            self.fail(f"{len(self.error_events)} error events for {self.write_stops} ring runs "
                      f"stopped by a write error and {len(self.read_errors)} failing read "
                      f"bursts; {self.unmatched_sources()}")
        self.check_background()

    def unmatched_sources(self, gap_cycles: int = 16) -> str:
        """A diagnosis for the failure message: the causes of error events grouped into
        clusters (each less than gap_cycles core cycles after the one before), with the events
        from a cluster's first cause to gap_cycles after its last; the clusters with fewer
        events than causes."""
        sources = sorted(self.error_sources)
        events = sorted(self.error_event_ps)
        gap = gap_cycles * self.core_ps
        clusters = []
        for ps, what in sources:
            if clusters and ps - clusters[-1][-1][0] < gap:
                clusters[-1].append((ps, what))
            else:
                clusters.append([(ps, what)])
        short = []
        for cluster in clusters:
            lo, hi = cluster[0][0], cluster[-1][0] + gap
            got = [e for e in events if lo <= e <= hi]
            if len(got) < len(cluster):
                short.append((cluster, got))
        if not short:
            return "every cluster of causes has as many events"
        cluster, got = short[0]
        t0 = cluster[0][0]
        causes = "; ".join(f"{what} at {(ps - t0) / self.core_ps:+.1f}" for ps, what in cluster)
        times = ", ".join(f"{(e - t0) / self.core_ps:+.1f}" for e in got)
        return (f"{len(short)} clusters of causes with fewer events than causes (of "
                f"{min(len(c) for c, _ in short)} to {max(len(c) for c, _ in short)} causes), "
                f"{sum(len(c) - len(g) for c, g in short)} events short; the first at "
                f"{t0} ps (core cycles from there): causes {causes}; events at {times or 'none'}")

    def check_background(self) -> None:
        """Every beat no burst addressed still holds the background."""
        size = self.mem.size
        now = np.frombuffer(self.mem.read(0, size), dtype=np.uint8).reshape(-1, 16)
        then = np.frombuffer(self.mem.background, dtype=np.uint8).reshape(-1, 16)
        changed = np.nonzero(np.any(now != then, axis=1))[0]
        stray = [int(b) for b in changed if int(b) not in self.written_beats]
        if stray:
            self.fail(f"{len(stray)} beats of memory changed that no burst addressed, the first "
                      f"at {16 * stray[0]:#x}")
