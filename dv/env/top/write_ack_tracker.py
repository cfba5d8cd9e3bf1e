"""Write acknowledgements seen at the AXI4 manager port, for the top-level ring hosts: takes the
memory agent's monitor items (AW, B), pairs each B with the oldest open burst of its ID and
counts, per 16-byte beat address, the writes answered OKAY and the writes still open. A host
checks with exposed_ok() that every beat of a record its ring index exposes was written and
acknowledged OKAY after the host last released the slot (requirements invariant: a record's
data is written and acknowledged before the index that exposes it)."""

from __future__ import annotations

import collections

import pyuvm

from sim.callback_subscriber import CallbackSubscriber

BEAT = 16


class WriteAckTracker(pyuvm.uvm_component):
    def build_phase(self):
        self.export = CallbackSubscriber("export", self, self._on_xfer)
        self.open = collections.defaultdict(collections.deque)  # ID -> [first beat, beats]
        self.acked = collections.Counter()      # beat address -> writes answered OKAY
        self.pending = collections.Counter()    # beat address -> writes not yet answered
        self.checked = 0

    def _on_xfer(self, item) -> None:
        if item.kind == "aw":
            first = item.addr - item.addr % BEAT
            self.open[item.id].append((first, item.beats))
            for n in range(item.beats):
                self.pending[first + BEAT * n] += 1
        elif item.kind == "b":
            if not self.open[item.id]:
                raise AssertionError(f"B with ID {item.id} and no write burst of that ID open")
            first, beats = self.open[item.id].popleft()
            for n in range(beats):
                addr = first + BEAT * n
                self.pending[addr] -= 1
                if item.resp == 0:
                    self.acked[addr] += 1

    def bus_reset(self) -> None:
        """The bus domain and the interconnect were reset: the bursts in flight are gone and
        will never be answered."""
        for queue in self.open.values():
            for first, beats in queue:
                for n in range(beats):
                    self.pending[first + BEAT * n] -= 1
            queue.clear()

    def snapshot(self, addr: int, length: int) -> list[int]:
        """OKAY counts of the beats of [addr, addr + length), taken when a slot is released."""
        return [self.acked[a] for a in range(addr, addr + length, BEAT)]

    def exposed_ok(self, addr: int, length: int, before: list[int] | None) -> str | None:
        """None if every beat of the record has an OKAY write since `before` and none open;
        else the reason."""
        for n, a in enumerate(range(addr, addr + length, BEAT)):
            if self.pending[a]:
                return f"beat at {a:#x} has a write still unanswered"
            if self.acked[a] <= (before[n] if before else 0):
                return f"beat at {a:#x} has no write acknowledged OKAY since the slot was freed"
        self.checked += 1
        return None
