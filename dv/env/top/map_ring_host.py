"""The host side of the correlation-map ring at the top level: polls RING_WR of ring 1 through
the register agent, reads each newly exposed slot from system memory at once (the record must
be complete when its index is exposed), keeps the record's beats (a job-done record's 11, a
map record's header and values) and releases the slots by writing RING_RD."""

from __future__ import annotations

import cocotb
import pyuvm
from cocotb.triggers import Lock, Timer

from env.regs import regmap as rm

REC_CORR_MAP = 0x02
REC_JOB_DONE = 0x04
JOB_BEATS = 11


class MapRingHost(pyuvm.uvm_component):
    """ConfigDB: "dma_cfg" (configuration dict); the test sets regs (the register-bus
    agent) and mem (the memory agent) in its connect phase. records: [(ring index, [beat,
    ...])] in ring order."""

    POLL_NS = 2000

    def build_phase(self):
        self.cfg = pyuvm.ConfigDB().get(self, "", "dma_cfg")
        self.regs = None
        self.mem = None
        self.slot_bytes = rm.BEAT_BYTES * rm.slot_beats(rm.RING_MAP, self.cfg)
        self.base = None
        self.size = 0
        self.consumed = 0
        self.polling = False
        self.records: list[tuple[int, list[int]]] = []
        self.lock = Lock()

    def attach(self, base: int, size_code: int) -> None:
        self.base = base
        self.size = 1 << size_code
        self.consumed = 0
        self.polling = True

    async def run_phase(self):
        cocotb.start_soon(self._poll())

    @staticmethod
    def record_beats(head: int) -> int:
        """Beats of the record whose first beat is head."""
        kind = head & 0xFF
        if kind == REC_JOB_DONE:
            return JOB_BEATS
        if kind == REC_CORR_MAP:
            count = (head >> 48) & 0xFFFF
            per_beat = 8 if ((head >> 24) & 0xFF) == 0 else 4
            return 1 + count // per_beat
        raise AssertionError(f"map ring: record type {kind:#x} is neither a map nor a job-done "
                             "record")

    async def poll_once(self) -> int:
        async with self.lock:
            return await self._poll_locked()

    async def _poll_locked(self) -> int:
        wr = await self.regs.read(rm.reg(rm.RING_MAP, rm.WR))
        if wr - self.consumed > self.size or wr < self.consumed:
            raise AssertionError(f"map ring: RING_WR = {wr} with {self.consumed} released "
                                 f"({self.size} slots)")
        for k in range(self.consumed, wr):
            addr = (self.base + (k % self.size) * self.slot_bytes) % self.mem.size
            head = int.from_bytes(self.mem.read_mem(addr, rm.BEAT_BYTES), "little")
            nbeats = min(self.record_beats(head), self.slot_bytes // rm.BEAT_BYTES)
            data = self.mem.read_mem(addr, nbeats * rm.BEAT_BYTES)
            beats = [int.from_bytes(data[rm.BEAT_BYTES * b:rm.BEAT_BYTES * (b + 1)], "little")
                     for b in range(nbeats)]
            self.records.append((k, beats))
        if wr != self.consumed:
            self.consumed = wr
            await self.regs.write(rm.reg(rm.RING_MAP, rm.RD), wr)
        return wr

    def job_records(self) -> list[list[int]]:
        return [beats for _, beats in self.records if beats[0] & 0xFF == REC_JOB_DONE]

    async def _poll(self):
        while True:
            await Timer(self.POLL_NS, "ns")
            if self.polling and self.base is not None:
                await self.poll_once()
