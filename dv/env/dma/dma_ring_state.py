"""What the specification lets one ring of the results DMA do, tracked from the test's side.

A ring holds 2^size_code slots of slot_beats beats from its base. Record k (counted from the
enable) lives in slot k mod size; its beats are written by INCR bursts that follow the ring
order without a gap (a burst may run on into the next slot only when the record fills its
slot, never past the ring end), never cross 4 KiB, have at most 16 beats and the AXI ID of
the ring. A record is exposed (RING_WR passes it) only when the B responses of all its beats
came back OKAY; an error stops the ring with RING_WR at the failing record. A burst never
writes the slot of a record the host has not released (k < RD + size).

Failures are collected in `errors` with the time they were seen; the scoreboard fails the test
on the first one.
"""

from __future__ import annotations

import collections

from env.regs import regmap as rm
from env.dma.dma_burst import Burst


class RingState:
    def __init__(self, ring: int, cfg: dict):
        self.ring = ring
        self.name = rm.RING_NAMES[ring]
        self.cfg = cfg
        self.slot_beats = rm.slot_beats(ring, cfg)
        self.slot_bytes = rm.BEAT_BYTES * self.slot_beats
        self.errors: list[str] = []
        self.regions: list[tuple[int, int]] = []  # (base, bytes) of every enable
        self.gen = 0
        self.reset()

    # ---- Configuration -----------------------------------------------------------------------
    def reset(self) -> None:
        """State of a disabled ring (after a reset of the design, or before an enable)."""
        self.gen += 1
        self.enabled = False
        self.base = 0
        self.size = 0
        self.count = 0
        self.timeout = 0
        # Records accepted at the input since the enable, in input order.
        self.expected = [collections.deque()]
        self.accepted = 0
        self.rec_len: list[int] = []      # map and snapshot rings: beats of record k
        self.open_beats = 0               # beats of the record still arriving
        self._open_record: list[int] = []
        self.cursor_k = 0                 # next beat the ring must write: record, beat
        self.cursor_off = 0
        self.acked = collections.Counter()
        self.acked_prefix = 0             # leading records whose beats all came back OKAY
        self.stop_record = None           # record of the first failing burst
        self.error_info = None            # (burst address, response, bus cycle)
        self.error_bursts = 0
        self.accepted_at_stop_seen = None
        self.wr_seen = 0
        self.consumed = 0
        self.rd = 0
        self.rd_acked = 0                 # RING_RD whose write has been answered
        self.max_unread = 0               # most RING_WR - rd_acked seen (an upper bound)
        self.events = 0
        self.event_base = 0               # events and acknowledged records at the last
        self.event_base_records = 0       # change of the coalescing count
        self.event_check = True
        self.skipped = 0
        self.drop_ok = False
        self.dropped_base = 0             # RING_DROPPED read at the enable
        self.slot_data: dict[int, bytes] = {}
        self.bursts: list[Burst] = []
        self.history: dict[bytes, int] = {}  # every record offered since the enable -> number

    def enable(self, base: int, size_code: int, count: int, timeout: int) -> None:
        self.reset()
        self.enabled = True
        self.base = base
        self.size = 1 << size_code
        self.count = count
        self.timeout = timeout
        self.regions.append((base, self.size * self.slot_bytes))

    def fail(self, message: str) -> None:
        self.errors.append(f"{self.name} ring: {message}")

    def slot_addr(self, k: int) -> int:
        return self.base + (k % self.size) * self.slot_bytes

    def record_beats(self, k: int) -> int | None:
        """Beats of record k, or None while it is still arriving (open_beats so far)."""
        if self.ring == rm.RING_EPOCH:
            return self.slot_beats
        if k < len(self.rec_len):
            return self.rec_len[k]
        return None

    # ---- Inputs --------------------------------------------------------------------------------
    def accept_epoch(self, data: bytes) -> None:
        if not self.enabled:
            return
        self.expected[0].append(data)
        self.history.setdefault(data, self.accepted)
        self.accepted += 1

    def accept_beat(self, data: int, last: bool) -> None:
        """A beat taken at the map or snapshot input."""
        if not self.enabled:
            return
        self.open_beats += 1
        if last:
            self.rec_len.append(self.open_beats)
            beats = self._open_record + [data]
            self.expected[0].append(b"".join(b.to_bytes(16, "little") for b in beats))
            self._open_record = []
            self.open_beats = 0
            self.accepted += 1
        else:
            self._open_record.append(data)

    # ---- AXI -------------------------------------------------------------------------------------
    def on_aw(self, aw, cycle: int) -> Burst | None:
        if not self.enabled:
            self.fail(f"burst at {aw.addr:#012x} while the ring is disabled")
            return None
        self._check_attributes(aw)
        expected = self.slot_addr(self.cursor_k) + rm.BEAT_BYTES * self.cursor_off
        if aw.addr != expected:
            self.fail(f"burst at {aw.addr:#012x} ({aw.beats} beats), the ring's next beat is at "
                      f"{expected:#012x} (record {self.cursor_k}, beat {self.cursor_off})")
            return None
        records = collections.Counter()
        for beat in range(aw.beats):
            length = self.record_beats(self.cursor_k)
            if length is None:
                if self.cursor_off >= self.open_beats:
                    self.fail(f"burst at {aw.addr:#012x} carries beat {self.cursor_off} of "
                              f"record {self.cursor_k}, which has not been offered")
                    return None
                length = self.slot_beats
            records[self.cursor_k] += 1
            self.cursor_off += 1
            if self.cursor_off == length:
                if beat < aw.beats - 1:
                    ends_slot = length == self.slot_beats
                    ring_end = (self.cursor_k + 1) % self.size == 0
                    if not ends_slot or ring_end:
                        where = "the ring end" if ring_end else "the end of record's beats"
                        self.fail(f"burst at {aw.addr:#012x} ({aw.beats} beats) runs past "
                                  f"{where} after record {self.cursor_k}")
                        return None
                self.cursor_k += 1
                self.cursor_off = 0
        for k in records:
            if k >= self.rd + self.size:
                self.fail(f"burst at {aw.addr:#012x} writes record {k} into the slot of record "
                          f"{k - self.size}, which the host has not released (RD = {self.rd})")
            if self.accepted_at_stop_seen is not None and k >= self.accepted_at_stop_seen:
                self.fail(f"burst at {aw.addr:#012x} writes record {k}, offered after the ring "
                          f"had stopped")
            if self.ring == rm.RING_EPOCH and k >= self.accepted:
                self.fail(f"burst at {aw.addr:#012x} writes record {k}; only {self.accepted} "
                          f"were offered")
        burst = Burst(self.gen, aw.addr, aw.beats, dict(records), cycle)
        self.bursts.append(burst)
        return burst

    def _check_attributes(self, aw) -> None:
        bad = burst_violations(aw, "AW")
        if bad:
            self.fail(f"burst at {aw.addr:#012x}: " + ", ".join(bad))

    def on_b(self, burst: Burst, resp: int, cycle: int) -> None:
        if burst.gen != self.gen:
            return
        if resp != rm.RESP_OKAY:
            self.error_bursts += 1
            if self.stop_record is None:
                self.stop_record = min(burst.records)
                self.error_info = (burst.addr, resp, cycle)
            return
        for k, beats in burst.records.items():
            self.acked[k] += beats
        while True:
            k = self.acked_prefix
            if self.stop_record is not None and k >= self.stop_record:
                break
            length = self.record_beats(k)
            if length is None or self.acked[k] < length:
                break
            self.acked_prefix += 1

    # ---- Index and events ----------------------------------------------------------------------
    def check_wr(self, value: int, where: str) -> bool:
        """An observed RING_WR; False if it breaks a rule (also recorded in errors)."""
        ok = True
        if value < self.wr_seen:
            self.fail(f"RING_WR went back from {self.wr_seen} to {value} ({where})")
            ok = False
        if value > self.acked_prefix:
            self.fail(f"RING_WR = {value} ({where}) exposes record {self.acked_prefix}, whose "
                      f"data have not all been acknowledged OKAY on B")
            ok = False
        if self.stop_record is not None and value > self.stop_record:
            self.fail(f"RING_WR = {value} ({where}) passed the failing record "
                      f"{self.stop_record}")
            ok = False
        if value - self.rd > self.size:
            self.fail(f"RING_WR = {value} with RING_RD = {self.rd}: more unread records than "
                      f"the {self.size} slots")
            ok = False
        self.wr_seen = max(self.wr_seen, value)
        return ok

    def set_count(self, count: int) -> None:
        """The coalescing count was rewritten while the ring runs (with every record exposed
        so far already covered by an event): later events count from here."""
        self.count = count
        self.event_base = self.events
        self.event_base_records = self.acked_prefix

    def on_event(self) -> None:
        self.events += 1
        if not self.event_check:
            return
        since = self.events - self.event_base
        need = self.event_base_records + (since * max(1, self.count) if self.timeout == 0
                                          else since)
        if self.acked_prefix < need:
            self.fail(f"threshold event {self.events} with only {self.acked_prefix} records "
                      f"acknowledged (count {self.count}, timeout {self.timeout})")

    # ---- Host side --------------------------------------------------------------------------
    def consume(self, upto: int, mem) -> None:
        """Read records consumed .. upto - 1 from memory and match them with the inputs."""
        for k in range(self.consumed, upto):
            data = mem.read(self.slot_addr(k), self.slot_bytes)
            self._match(k, data)
            self.slot_data[k % self.size] = data
        self.consumed = max(self.consumed, upto)

    def _match(self, k: int, data: bytes) -> None:
        if self.ring != rm.RING_EPOCH:
            queue = self.expected[0]
            if not queue:
                self.fail(f"record {k} exposed, but no record was offered")
                return
            want = queue.popleft()
            if data[:len(want)] != want:
                self.fail(f"record {k} differs from the record offered: "
                          f"{_first_difference(data, want)}")
            return
        for queue in self.expected:
            if queue and queue[0] == data:
                queue.popleft()
                return
        if self.drop_ok:
            for queue in self.expected:
                for depth, want in enumerate(queue):
                    if want == data:
                        self.skipped += depth
                        for _ in range(depth + 1):
                            queue.popleft()
                        return
        heads = [q[0] for q in self.expected if q]
        detail = "; ".join(f"next expected: {_first_difference(data, h)}" for h in heads) or \
            "no record pending"
        if data in self.history:
            detail += f"; the slot holds the record offered as number {self.history[data]}"
        elif any(data == old for old in self.slot_data.values()):
            detail += "; the slot holds a record matched before"
        self.fail(f"record {k} in slot {k % self.size} matches no record offered ({detail})")

    def pending(self) -> int:
        return sum(len(q) for q in self.expected)


def burst_violations(ax, kind: str) -> list[str]:
    """The rules of the integration page ("AXI4 manager attributes") an AW or AR payload
    breaks: full-width INCR bursts of at most 16 beats that never cross 4 KiB, beat aligned,
    normal non-cacheable bufferable, unprivileged and Non-secure data accesses (AxPROT
    0b010); writes also not locked and QoS 0 (the page gives these for AW only)."""
    bad = []
    rules = [("SIZE", ax.size, rm.AW_SIZE), ("BURST", ax.burst, rm.AW_BURST_INCR)]
    if kind == "AW":
        rules += [("CACHE", ax.cache, rm.AW_CACHE), ("PROT", ax.prot, rm.AW_PROT),
                  ("LOCK", ax.lock, rm.AW_LOCK), ("QOS", ax.qos, rm.AW_QOS)]
    else:
        rules += [("CACHE", ax.cache, rm.AR_CACHE), ("PROT", ax.prot, rm.AR_PROT)]
    for name, value, want in rules:
        if value != want:
            bad.append(f"{kind}{name} {value:#x}")
    if ax.beats > rm.BURST_BEATS_MAX:
        bad.append(f"{ax.beats} beats")
    if (ax.addr % rm.PAGE_BYTES) + rm.BEAT_BYTES * ax.beats > rm.PAGE_BYTES:
        bad.append("crosses a 4 KiB boundary")
    if ax.addr % rm.BEAT_BYTES:
        bad.append("not beat aligned")
    return bad


def _first_difference(got: bytes, want: bytes) -> str:
    for beat in range(0, min(len(got), len(want)), 16):
        g = int.from_bytes(got[beat:beat + 16], "little")
        w = int.from_bytes(want[beat:beat + 16], "little")
        if g != w:
            return f"beat {beat // 16} is {g:#034x}, expected {w:#034x}"
    return "equal"
