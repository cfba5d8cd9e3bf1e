"""The host side of the epoch ring at the top level (the host's driver of the ring): polls
RING_WR through the register agent, reads each newly exposed record from system memory at
once (the record must be complete when its index is exposed), publishes (ring index, bytes)
on its analysis port and releases the slots by writing RING_RD. With a write-acknowledgement
tracker (`acks`, fed by the memory agent's monitor) it also checks that every beat of an
exposed record was written and acknowledged OKAY after its slot was last released."""

from __future__ import annotations

import cocotb
import pyuvm
from cocotb.triggers import Timer

from env.regs import regmap as rm


class EpochRingHost(pyuvm.uvm_component):
    """ConfigDB: "dma_cfg" (configuration dict); the test sets regs (the register-bus
    agent) and mem (the memory agent) in its connect phase."""

    POLL_NS = 4000

    def build_phase(self):
        cdb = pyuvm.ConfigDB()
        self.regs = None
        self.mem = None
        self.cfg = cdb.get(self, "", "dma_cfg")
        self.ap = pyuvm.uvm_analysis_port("ap", self)
        self.slot_bytes = 16 * rm.epoch_slot_beats(self.cfg["num_fingers"])
        self.base = None
        self.size = 0
        self.consumed = 0
        self.polling = False
        self.last_wr = 0
        self.in_poll = False
        self.acks = None        # WriteAckTracker, when the memory agent's monitor feeds one
        self.released: dict[int, list[int]] = {}   # slot -> OKAY counts at its release

    def attach(self, base: int, size_code: int) -> None:
        """The ring was enabled at base with 2^size_code slots (indices restart at 0)."""
        self.base = base
        self.size = 1 << size_code
        self.consumed = 0
        self.last_wr = 0
        self.released = {}
        self.polling = True

    async def run_phase(self):
        cocotb.start_soon(self._poll())

    async def poll_once(self) -> int:
        wr = await self.regs.read(rm.reg(rm.RING_EPOCH, rm.WR))
        if wr < self.last_wr:
            raise AssertionError(f"RING_WR went back from {self.last_wr} to {wr}")
        if wr - self.consumed > self.size:
            raise AssertionError(f"RING_WR = {wr} with {self.consumed} released: more records "
                                 f"than the {self.size} slots")
        self.last_wr = wr
        for k in range(self.consumed, wr):
            addr = self.base + (k % self.size) * self.slot_bytes
            if self.acks is not None:
                why = self.acks.exposed_ok(addr, self.slot_bytes, self.released.get(k % self.size))
                if why is not None:
                    raise AssertionError(f"RING_WR = {wr} exposes record {k}: {why}")
            self.ap.write((k, self.mem.read_mem(addr % self.mem.size, self.slot_bytes)))
        if wr != self.consumed:
            if self.acks is not None:
                for k in range(self.consumed, wr):
                    addr = self.base + (k % self.size) * self.slot_bytes
                    self.released[k % self.size] = self.acks.snapshot(addr, self.slot_bytes)
            self.consumed = wr
            await self.regs.write(rm.reg(rm.RING_EPOCH, rm.RD), wr)
        return wr

    async def detach(self) -> None:
        """Stop polling (before a reset): returns once no access of the host is in flight."""
        self.polling = False
        while self.in_poll:
            await Timer(100, "ns")

    async def _poll(self):
        while True:
            await Timer(self.POLL_NS, "ns")
            if self.polling and self.base is not None:
                self.in_poll = True
                try:
                    await self.poll_once()
                finally:
                    self.in_poll = False
