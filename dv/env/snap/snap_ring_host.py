"""The host side of the snapshot ring (ring 2) at the top level: polls RING_WR through the
register agent, reads each newly exposed slot from system memory at once (a record must be
complete when its index is exposed), keeps the record's beats (header, A / 8 data beats,
trailer, A from the header) and releases the slots by writing RING_RD. While `hold` is set it
reads nothing and releases nothing, so the ring fills and holds the snapshot unit."""

from __future__ import annotations

import cocotb
import pyuvm
from cocotb.triggers import Lock, Timer

from acg_model import snap as sm
from env.regs import regmap as rm


class SnapRingHost(pyuvm.uvm_component):
    """The test sets regs (RegAgent) and mem (SysMem) in its connect phase. records:
    [(ring index, [beat, ...])] in ring order."""

    POLL_NS = 1000

    def build_phase(self):
        self.regs = None
        self.mem = None
        self.slot_bytes = rm.BEAT_BYTES * sm.SLOT_BEATS
        self.base = None
        self.size = 0
        self.consumed = 0
        self.polling = False
        self.hold = False
        self.records: list[tuple[int, list[int]]] = []
        self.lock = Lock()

    def attach(self, base: int, size_code: int) -> None:
        self.base = base
        self.size = 1 << size_code
        self.consumed = 0
        self.records = []
        self.polling = True

    async def enable(self, base: int, size_code: int, count: int = 1, timeout: int = 0):
        """Program and enable the snapshot ring, then poll it."""
        r = rm.RING_SNAP
        await self.regs.write(rm.reg(r, rm.BASE_LO), base & 0xFFFFFFFF)
        await self.regs.write(rm.reg(r, rm.BASE_HI), base >> 32)
        await self.regs.write(rm.reg(r, rm.TIMEOUT), timeout)
        await self.regs.write(rm.reg(r, rm.CTRL), rm.ctrl_value(size_code, count))
        status = await self.regs.read(rm.reg(r, rm.STATUS))
        assert status & rm.STATUS_RUNNING, f"snapshot ring not running (RING_STATUS {status:#x})"
        self.attach(base, size_code)

    async def run_phase(self):
        cocotb.start_soon(self._poll())

    async def poll_once(self) -> int:
        async with self.lock:
            return await self._poll_locked()

    async def _poll_locked(self) -> int:
        wr = await self.regs.read(rm.reg(rm.RING_SNAP, rm.WR))
        if wr - self.consumed > self.size or wr < self.consumed:
            raise AssertionError(f"snapshot ring: RING_WR = {wr} with {self.consumed} released "
                                 f"({self.size} slots)")
        for k in range(self.consumed, wr):
            addr = (self.base + (k % self.size) * self.slot_bytes) % self.mem.size
            head = int.from_bytes(self.mem.read_mem(addr, rm.BEAT_BYTES), "little")
            announced = sm.decode_header(head)["announced"]
            nbeats = min(announced // sm.BEAT_SAMPLES + 2, sm.SLOT_BEATS)
            data = self.mem.read_mem(addr, nbeats * rm.BEAT_BYTES)
            beats = [int.from_bytes(data[rm.BEAT_BYTES * b:rm.BEAT_BYTES * (b + 1)], "little")
                     for b in range(nbeats)]
            self.records.append((k, beats))
        if wr != self.consumed:
            self.consumed = wr
            await self.regs.write(rm.reg(rm.RING_SNAP, rm.RD), wr)
        return wr

    def beats(self) -> list[list[int]]:
        return [beats for _, beats in self.records]

    async def _poll(self):
        while True:
            await Timer(self.POLL_NS, "ns")
            if self.polling and not self.hold and self.base is not None:
                await self.poll_once()
