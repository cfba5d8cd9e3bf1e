"""Adversarial AXI4 subordinate (memory) built on cocotbext-axi: its bus and transaction
classes bind the harness's m_axi_* ports, its B and R sources and AR sink drive those channels,
its Memory holds the data; this class holds AWREADY and WREADY itself and decides when and in
which order each response goes out.

It uses every freedom AXI4 leaves a subordinate (AxiMemCfg): AWREADY only after the burst's
WVALID or only after its last W beat (W accepted before AW), write responses reordered across
IDs (in order within an ID), long and random latencies with many bursts in flight, read beats
of different IDs interleaved with idle cycles between beats, withholding of every ready and
response valid, and SLVERR or DECERR on chosen or random bursts (an ErrorPlan): a failing write
burst writes nothing, a failing read burst answers the error on all or some of its beats with
random data on those beats.

Timing: one coroutine samples the AW and W handshakes at every bus clock edge while either
valid is high and sets AWREADY and WREADY for the next cycle, so a ready never depends
combinationally on a valid. A write response is due b_latency cycles after the later of the
AW and last-W handshakes (the B handshake then happens at that edge when BREADY is high);
the first read beat r_latency cycles after the AR handshake. Between due responses the
schedulers sleep on one timer, not per cycle. A bus reset clears every burst in flight.
"""

from __future__ import annotations

import collections
import random

import cocotb
from cocotb.simtime import get_sim_time
from cocotb.triggers import Event, FallingEdge, First, RisingEdge, Timer
from cocotbext.axi import AxiBurstType, AxiResp
from cocotbext.axi.memory import Memory
from cocotbext.axi.axi_channels import (AxiARSink, AxiAWTransaction, AxiBSource,
                                        AxiBTransaction, AxiRSource, AxiRTransaction,
                                        AxiWTransaction)

from agents.axi_mem.mem_burst import MemBurst
from agents.axi_mem.pauses import pause_random


class AxiAdversary:
    """bus: cocotbext-axi AxiBus of the port; reset: active-low bus reset handle; memory:
    cocotbext-axi Memory (addresses taken modulo its size); plan: ErrorPlan."""

    def __init__(self, bus, clock, reset, cfg, memory: Memory, plan, rng: random.Random,
                 log):
        self.cfg = cfg
        self.clock = clock
        self.reset = reset
        self.mem = memory
        self.plan = plan
        self.rng = rng
        self.log = log
        self.aw_bus = bus.write.aw
        self.w_bus = bus.write.w
        self.lanes = len(self.w_bus.wdata) // 8
        self.b_src = AxiBSource(bus.write.b, clock, reset, reset_active_level=False)
        self.ar_sink = AxiARSink(bus.read.ar, clock, reset, reset_active_level=False)
        self.r_src = AxiRSource(bus.read.r, clock, reset, reset_active_level=False)
        # One response queued ahead at most, so that the choice of the next one is late.
        self.b_src.queue_occupancy_limit = 1
        self.r_src.queue_occupancy_limit = 1
        self.ar_sink.queue_occupancy_limit = 1
        for chan in (self.b_src, self.ar_sink, self.r_src):
            chan.log.setLevel("WARNING")
        self.aw_bus.awready.setimmediatevalue(0)
        self.w_bus.wready.setimmediatevalue(0)
        self._pause = {"aw": None, "w": None}
        self.t0 = None
        self.period = None
        self.tasks: list = []
        self.violations: list[str] = []
        # Statistics of the orderings used, for the tests' evidence.
        self.stats = collections.Counter()
        self.writes: list[MemBurst] = []      # every write burst paired, in pairing order
        self.b_order: list[tuple[int, int]] = []  # (ID, completion order) as sent
        self.read_beat_resp = collections.defaultdict(collections.deque)  # beat addr -> resps
        self._clear()
        self.apply_cfg(cfg)

    # ---- Configuration -----------------------------------------------------------------------
    def apply_cfg(self, cfg) -> None:
        self.cfg = cfg
        self.plan.cfg = cfg
        for name in ("aw", "w", "b", "ar", "r"):
            busy = cfg.busy_of(name)
            gen = pause_random(random.Random(self.rng.random()), busy) if busy else None
            self.set_pause(name, gen)

    def set_pause(self, channel: str, generator) -> None:
        """A channel's withholding from a generator of booleans (None: never)."""
        if channel in self._pause:
            self._pause[channel] = generator
            return
        chan = {"b": self.b_src, "ar": self.ar_sink, "r": self.r_src}[channel]
        if generator is None:
            chan.clear_pause_generator()
            chan.pause = False
        else:
            chan.set_pause_generator(generator)

    def _paused(self, channel: str) -> bool:
        gen = self._pause[channel]
        return bool(next(gen)) if gen is not None else False

    # ---- Life cycle ------------------------------------------------------------------------
    async def start(self) -> None:
        """Measure the bus clock, then serve the port across resets."""
        await RisingEdge(self.clock)
        first = get_sim_time("ps")
        await RisingEdge(self.clock)
        self.period = get_sim_time("ps") - first
        self.t0 = first
        cocotb.start_soon(self._reset_watch())

    async def _reset_watch(self):
        while True:
            if int(self.reset.value):
                self._start_engines()
                await FallingEdge(self.reset)
            self._stop_engines()
            await RisingEdge(self.reset)

    def _start_engines(self):
        self.tasks = [cocotb.start_soon(self._write_engine()),
                      cocotb.start_soon(self._b_engine()),
                      cocotb.start_soon(self._ar_engine()),
                      cocotb.start_soon(self._r_engine())]

    def _stop_engines(self):
        for task in self.tasks:
            task.cancel()
        self.tasks = []
        self._clear()
        for chan in (self.b_src, self.ar_sink, self.r_src):
            chan.clear()
        self.aw_bus.awready.value = 0
        self.w_bus.wready.value = 0

    def _clear(self):
        self.aw_q = collections.deque()       # (AW payload, cycle) not yet paired with W
        self.w_cur: list = []                 # beats of the W burst in progress
        self.w_first = -1
        self.w_done = collections.deque()     # (beats, first cycle, last cycle)
        self.n_aw = 0
        self.n_wdone = 0
        self.aw_modes: dict[int, str] = {}
        self.writes_open = 0
        self.reads_open = 0
        self.seq = 0
        self.b_pending = collections.defaultdict(collections.deque)
        self.r_pending = collections.defaultdict(collections.deque)
        self._b_wake = Event()
        self._r_wake = Event()
        self._read_done = Event()

    # ---- Time --------------------------------------------------------------------------------
    def cycle(self) -> int:
        """The bus cycle: the number of the last rising edge at or before now."""
        return int((get_sim_time("ps") - self.t0) // self.period)

    async def _sleep_until_push(self, edge: int, wake: Event) -> None:
        """Until the middle of the cycle before `edge` (a push then drives at `edge`), or until
        woken."""
        target = self.t0 + (edge - 0.5) * self.period
        delta = int(target - get_sim_time("ps"))
        if delta > 0:
            await First(Timer(delta, "ps"), wake.wait())

    # ---- AW and W ----------------------------------------------------------------------------
    def _aw_mode(self, index: int) -> str:
        mode = self.aw_modes.get(index)
        if mode is None:
            mode = self.cfg.aw_order
            if mode == "mixed":
                mode = self.rng.choice(("free", "after_wvalid", "after_wlast"))
            self.aw_modes[index] = mode
        return mode

    def _aw_allowed(self, w_waiting: bool) -> bool:
        """AWREADY for the next AW: w_waiting is a W beat valid at this edge and not taken,
        which belongs to the W burst after the completed ones."""
        if self.cfg.max_writes is not None and self.writes_open >= self.cfg.max_writes:
            return False
        k = self.n_aw
        mode = self._aw_mode(k)
        if mode == "after_wvalid":
            return self.n_wdone > k or (self.n_wdone == k and (bool(self.w_cur) or w_waiting))
        if mode == "after_wlast":
            return self.n_wdone > k
        return True

    async def _write_engine(self):
        aw, w = self.aw_bus, self.w_bus
        awready = wready = 0
        aw.awready.value = 0
        w.wready.value = 0
        edge = RisingEdge(self.clock)
        while True:
            await edge
            now = self.cycle()
            awvalid = int(aw.awvalid.value)
            wvalid = int(w.wvalid.value)
            if awvalid and awready:
                obj = AxiAWTransaction()
                aw.sample(obj)
                self._take_aw(obj, now)
            w_taken = bool(wvalid and wready)
            if w_taken:
                obj = AxiWTransaction()
                w.sample(obj)
                self._take_w(obj, now)
            self._pair()
            awready = int(self._aw_allowed(bool(wvalid) and not w_taken)
                          and not self._paused("aw"))
            wready = int(not self._paused("w"))
            aw.awready.value = awready
            w.wready.value = wready
            if not awvalid and not wvalid:
                # Nothing offered: sleep until a valid rises. The readies stay as set; a
                # handshake needs a valid, which wakes this loop before its edge.
                await First(RisingEdge(aw.awvalid), RisingEdge(w.wvalid))

    def _take_aw(self, obj, now: int) -> None:
        mode = self._aw_mode(self.n_aw)
        self.stats[f"aw_{mode}"] += 1
        if self.n_wdone > self.n_aw:
            self.stats["aw_after_whole_w"] += 1
        elif self.n_wdone == self.n_aw and self.w_cur:
            self.stats["aw_after_some_w"] += 1
        self.aw_q.append((obj, now))
        self.n_aw += 1
        self.writes_open += 1

    def _take_w(self, obj, now: int) -> None:
        if not self.w_cur:
            self.w_first = now
        self.w_cur.append((int(obj.wdata), int(getattr(obj, "wstrb", (1 << self.lanes) - 1))))
        if int(obj.wlast):
            self.w_done.append((self.w_cur, self.w_first, now))
            self.w_cur = []
            self.n_wdone += 1

    def _addresses(self, addr: int, length: int, size: int, burst: int) -> list[int]:
        nbytes = 1 << size
        aligned = addr // nbytes * nbytes
        out = []
        cur = aligned
        span = nbytes * length
        low = addr // span * span
        for _ in range(length):
            out.append(cur)
            if burst != AxiBurstType.FIXED:
                cur += nbytes
                if burst == AxiBurstType.WRAP and cur == low + span:
                    cur = low
        return out

    def _pair(self) -> None:
        while self.aw_q and self.w_done:
            aw, aw_cycle = self.aw_q.popleft()
            beats, first, last = self.w_done.popleft()
            bid = int(aw.awid)
            addr = int(aw.awaddr)
            length = int(aw.awlen) + 1
            if len(beats) != length:
                self.violations.append(f"write burst at {addr:#x}: {len(beats)} W beats for "
                                       f"AWLEN + 1 = {length}")
            burst = MemBurst(True, bid, addr, length, self.seq, aw_cycle, first, last)
            self.seq += 1
            resp = self.plan.decide(True, bid, addr, length, self.lanes)
            if resp is None:
                for beat_addr, (data, strb) in zip(
                        self._addresses(addr, length, int(aw.awsize), int(aw.awburst)), beats):
                    self._write_beat(beat_addr, data, strb)
            else:
                burst.resp = int(resp)
            latency = max(1, self.cfg.b_latency.sample(self.rng))
            burst.due = max(aw_cycle, last) + latency
            self.writes.append(burst)
            self.b_pending[bid].append(burst)
            self._b_wake.set()

    def _write_beat(self, addr: int, data: int, strb: int) -> None:
        word = addr // self.lanes * self.lanes
        raw = data.to_bytes(self.lanes, "little")
        full = (1 << self.lanes) - 1
        if strb == full:
            self.mem.write(word % self.mem.size, raw)
            return
        for lane in range(self.lanes):
            if strb >> lane & 1:
                self.mem.write((word + lane) % self.mem.size, raw[lane:lane + 1])

    # ---- B -------------------------------------------------------------------------------------
    def _pick(self, ready: list[MemBurst], order: str) -> MemBurst:
        if order == "in_order" or len(ready) == 1:
            return min(ready, key=lambda b: b.seq)
        if order == "youngest":
            return max(ready, key=lambda b: b.seq)
        return self.rng.choice(ready)

    async def _b_engine(self):
        while True:
            self._b_wake.clear()
            heads = [q[0] for q in self.b_pending.values() if q]
            if not heads:
                await self._b_wake.wait()
                continue
            now = self.cycle()
            ready = [b for b in heads if b.due - 1 <= now + 1]
            if not ready:
                await self._sleep_until_push(min(b.due for b in heads) - 1, self._b_wake)
                continue
            burst = self._pick(ready, self.cfg.b_order)
            self.b_pending[burst.id].popleft()
            if any(b.seq < burst.seq for b in heads if b is not burst):
                self.stats["b_reordered"] += 1
                if burst.resp:
                    self.stats["b_error_reordered"] += 1
            b = AxiBTransaction()
            b.bid = burst.id
            b.bresp = burst.resp or AxiResp.OKAY
            self.b_order.append((burst.id, burst.seq))
            await self.b_src.send(b)
            self.writes_open -= 1

    # ---- AR and R ------------------------------------------------------------------------------
    async def _ar_engine(self):
        while True:
            while self.cfg.max_reads is not None and self.reads_open >= self.cfg.max_reads:
                self._read_done.clear()
                await self._read_done.wait()
            ar = await self.ar_sink.recv()
            now = self.cycle()
            rid = int(ar.arid)
            addr = int(ar.araddr)
            length = int(ar.arlen) + 1
            burst = MemBurst(False, rid, addr, length, self.seq, now)
            self.seq += 1
            resp = self.plan.decide(False, rid, addr, length, self.lanes)
            bad = set()
            if resp is not None:
                if self.cfg.read_error_beats == "all" or length == 1:
                    bad = set(range(length))
                else:
                    bad = set(self.rng.sample(range(length), self.rng.randint(1, length)))
                burst.resp = int(resp)
            for n, beat_addr in enumerate(
                    self._addresses(addr, length, int(ar.arsize), int(ar.arburst))):
                word = beat_addr // self.lanes * self.lanes
                if n in bad:
                    data = self.rng.getrandbits(8 * self.lanes)
                    beat_resp = int(resp)
                else:
                    raw = self.mem.read(word % self.mem.size, self.lanes)
                    data = int.from_bytes(raw, "little")
                    beat_resp = int(AxiResp.OKAY)
                burst.data.append(data)
                burst.beat_resp.append(beat_resp)
                self.read_beat_resp[word].append(beat_resp)
            burst.due = now + max(1, self.cfg.r_latency.sample(self.rng))
            self.reads_open += 1
            self.r_pending[rid].append(burst)
            self._r_wake.set()

    async def _r_engine(self):
        current = None
        next_push = 0
        while True:
            self._r_wake.clear()
            heads = [q[0] for q in self.r_pending.values() if q]
            if not heads:
                await self._r_wake.wait()
                continue
            now = self.cycle()
            if current is not None and not self.cfg.r_interleave:
                candidates = [current]
            else:
                candidates = heads
            ready = [b for b in candidates if self._r_push_edge(b, next_push) <= now + 1]
            if not ready:
                edge = min(self._r_push_edge(b, next_push) for b in candidates)
                await self._sleep_until_push(edge, self._r_wake)
                continue
            burst = self.rng.choice(ready) if self.cfg.r_interleave else \
                min(ready, key=lambda b: b.seq)
            if current is not None and burst is not current:
                self.stats["r_interleaved"] += 1
            n = burst.sent
            r = AxiRTransaction()
            r.rid = burst.id
            r.rdata = burst.data[n]
            r.rresp = burst.beat_resp[n]
            r.rlast = int(n == burst.beats - 1)
            await self.r_src.send(r)
            burst.sent += 1
            if burst.sent == burst.beats:
                self.r_pending[burst.id].popleft()
                self.reads_open -= 1
                self._read_done.set()
                current = None
            else:
                current = burst
            next_push = self.cycle() + self.cfg.r_gap.sample(self.rng)

    @staticmethod
    def _r_push_edge(burst: MemBurst, next_push: int) -> int:
        first = burst.due - 1
        return first if burst.sent == 0 else max(first, next_push)
