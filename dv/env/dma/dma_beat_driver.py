"""Driver of one record-beat input of the results DMA (correlation-map or snapshot ring,
rec_beat_t with its end-of-record marker): plays queued records beat by beat with random idle
cycles between beats, holds each beat until it is taken (a full ring back-pressures this
input), and reports every beat taken to the scoreboard's ring. While `hold` is set no new
record is started (the record in progress is finished)."""

from __future__ import annotations

import collections
import random
import zlib

import cocotb
import pyuvm
from cocotb.triggers import Event, RisingEdge

from env.dma import dma_types as dt


class DmaBeatDriver(pyuvm.uvm_component):
    """ConfigDB: "dut", "scoreboard", "seed"; the ring (RING_MAP or RING_SNAP) and the port
    prefix ("map" or "snap") are set after construction."""

    def build_phase(self):
        cdb = pyuvm.ConfigDB()
        self.dut = cdb.get(self, "", "dut")
        self.sb = cdb.get(self, "", "scoreboard")
        self.rng = random.Random(cdb.get(self, "", "seed") ^ zlib.crc32(self.get_name().encode()))
        self.ring = None
        self.prefix = None
        self.queue = collections.deque()  # (beat data, last)
        self.idle_prob = 0.0              # chance of an idle cycle before a beat
        self.records_taken = 0
        self.beats_taken = 0
        self.max_wait = 0
        self.hold = False                 # start no new record while set
        self._in_record = False           # beats of a record taken, its last one not yet
        self._valid = False
        self._flush = False
        self._wake = Event()

    def start_of_simulation_phase(self):
        getattr(self.dut, f"{self.prefix}_valid_i").value = 0
        getattr(self.dut, f"{self.prefix}_i").value = 0

    def send(self, beats: list[int]) -> None:
        for index, beat in enumerate(beats):
            self.queue.append((beat, index == len(beats) - 1))
        self._wake.set()

    def busy(self) -> bool:
        return bool(self.queue) or self._valid

    def between_records(self) -> bool:
        """No beat on the port and no record partly taken."""
        return not self._valid and not self._in_record

    def set_hold(self, on: bool) -> None:
        """Offer no new record while on; a release wakes the driver."""
        self.hold = on
        self._wake.set()

    def flush(self) -> None:
        self.queue.clear()
        self._in_record = False
        self._flush = True
        self._wake.set()

    async def run_phase(self):
        cocotb.start_soon(self._drive())

    async def _drive(self):
        dut = self.dut
        valid_h = getattr(dut, f"{self.prefix}_valid_i")
        data_h = getattr(dut, f"{self.prefix}_i")
        ready_h = getattr(dut, f"{self.prefix}_ready_o")
        current = None
        wait = 0
        while True:
            if not self._valid and (not self.queue or (self.hold and not self._in_record)):
                valid_h.value = 0
                self._wake.clear()
                await self._wake.wait()
            await RisingEdge(dut.clk_core_o)
            if self._flush:
                self._flush = False
                self._valid = False
            elif self._valid:
                if int(ready_h.value):
                    self._valid = False
                    self.beats_taken += 1
                    self.records_taken += int(current[1])
                    self._in_record = not current[1]
                    self.sb.rings[self.ring].accept_beat(current[0], current[1])
                else:
                    wait += 1
                    self.max_wait = max(self.max_wait, wait)
            starting = not self._in_record
            if not self._valid and self.queue and not (self.hold and starting) and \
                    self.rng.random() >= self.idle_prob:
                current = self.queue.popleft()
                data_h.value = dt.pack_rec_beat(*current)
                self._valid = True
                wait = 0
            valid_h.value = int(self._valid)
