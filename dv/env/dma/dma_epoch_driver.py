"""Driver of the epoch-record input (one valid/ready stream, epoch_rec_in_t, from the loop
engine): plays the queued records with random idle cycles between them, and reports every
handshake to the scoreboard's epoch ring with the record the reference model packs for it.
The DMA holds the input while the ring has a free slot for the record and its queue has no
room (results DMA unit page, "When a record is dropped"), for as long as memory makes it: the
driver measures the longest wait, and fails a record that waits more than stall_limit core
cycles only where a test sets a limit. While `hold` is set no new record is offered."""

from __future__ import annotations

import collections
import random

import cocotb
import pyuvm
from cocotb.triggers import Event, RisingEdge

from env.dma import dma_records as rec
from env.regs import regmap as rm


class DmaEpochDriver(pyuvm.uvm_component):
    """ConfigDB: "dut", "dma_cfg", "scoreboard", "seed"."""

    STALL_LIMIT = None

    def build_phase(self):
        cdb = pyuvm.ConfigDB()
        self.dut = cdb.get(self, "", "dut")
        self.cfg = cdb.get(self, "", "dma_cfg")
        self.sb = cdb.get(self, "", "scoreboard")
        self.rng = random.Random(cdb.get(self, "", "seed") ^ 0xE90C)
        self.queue = collections.deque()
        self.gap = 0                 # most idle cycles after a record
        self.min_gap = 0             # fewest idle cycles after a record
        self.stall_limit = self.STALL_LIMIT
        self.hold = False            # offer no new record while set
        self.max_wait = 0
        self.offered = 0
        self.accepted = 0
        self.accept_cycles: list[int] = []  # core cycle of every handshake
        self._wake = Event()
        self._valid = False
        self._flush = False

    def start_of_simulation_phase(self):
        self.dut.epoch_valid_i.value = 0
        self.dut.epoch_i.value = 0

    def send(self, record: dict) -> None:
        self.queue.append(record)
        self.offered += 1
        self._wake.set()

    def busy(self) -> bool:
        return bool(self.queue) or self._valid

    def offering(self) -> bool:
        """A record is on the port, waiting for its handshake."""
        return self._valid

    def set_hold(self, on: bool) -> None:
        """Offer no new record while on; a release wakes the driver."""
        self.hold = on
        self._wake.set()

    def flush(self) -> None:
        """Forget everything queued and drop the record offered (a reset of the design)."""
        self.queue.clear()
        self._flush = True
        self._wake.set()

    async def run_phase(self):
        cocotb.start_soon(self._drive())

    async def _drive(self):
        dut = self.dut
        current = None
        wait = 0
        gap_left = 0
        while True:
            if not self._valid and (not self.queue or self.hold) and not gap_left:
                dut.epoch_valid_i.value = 0
                self._wake.clear()
                await self._wake.wait()
            await RisingEdge(dut.clk_core_o)
            ready = int(dut.epoch_ready_o.value)
            cycle = int(dut.core_cycle_o.value)
            if self._flush:
                self._flush = False
                self._valid = False
                gap_left = 0
                ready = 0
            if self._valid:
                if ready:
                    self._valid = False
                    self.accepted += 1
                    self.accept_cycles.append(cycle)
                    self.sb.rings[rm.RING_EPOCH].accept_epoch(rec.epoch_record(current, self.cfg))
                    gap_left = self.rng.randint(min(self.min_gap, self.gap), self.gap) \
                        if self.gap else 0
                else:
                    wait += 1
                    self.max_wait = max(self.max_wait, wait)
                    if self.stall_limit is not None and wait > self.stall_limit:
                        self.sb.fail(f"epoch input held back for more than {self.stall_limit} "
                                     f"core cycles")
            if not self._valid:
                if gap_left:
                    gap_left -= 1
                elif self.queue and not self.hold:
                    current = self.queue.popleft()
                    dut.epoch_i.value = rec.epoch_port_value(current, self.cfg)
                    self._valid = True
                    wait = 0
            dut.epoch_valid_i.value = int(self._valid)
