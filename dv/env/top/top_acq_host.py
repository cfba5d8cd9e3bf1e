"""Host-side sequences of the acquisition unit at the top level, typed from the register page
("Acquisition") and the formats page ("Acquisition job descriptor"): the descriptor ring in
system memory, the queue enable, HEAD, the handover pool and templates, the correlation-map
ring, and the unit's counters. Every access goes through the AXI4-Lite register agent with its
response checked."""

from __future__ import annotations

from acg_model.acq_desc import encode_descriptor

from env.regs import regmap as rm
from env.acq import acq_regmap as arm

DESC_BYTES = 128


class TopAcqHost:
    def __init__(self, regs, mem):
        self.regs = regs
        self.mem = mem
        self.base = None
        self.size = 0
        self.head = 0

    async def enable_queue(self, base: int, log2_size: int) -> None:
        """Program and enable the descriptor ring; the queue must run with HEAD = TAIL = 0."""
        await self.regs.write(arm.BASE_LO, base & 0xFFFF_FFFF)
        await self.regs.write(arm.BASE_HI, base >> 32)
        await self.regs.write(arm.SIZE, log2_size)
        await self.regs.write(arm.CTRL, arm.CTRL_ENABLE)
        status = await self.regs.read(arm.STATUS)
        assert status & arm.STATUS_RUNNING and not status & arm.STATUS_REFUSED, \
            f"acquisition queue enable: ACQ_STATUS {status:#x}"
        for reg, name in ((arm.HEAD, "ACQ_HEAD"), (arm.TAIL, "ACQ_TAIL")):
            value = await self.regs.read(reg)
            assert value == 0, f"{name} = {value} after the enable"
        self.base = base
        self.size = 1 << log2_size
        self.head = 0

    def place(self, desc) -> int:
        """Write a descriptor into the slot at the host's head (published by publish())."""
        index = self.head
        addr = self.base + (index % self.size) * DESC_BYTES
        self.mem.write_mem(addr % self.mem.size, encode_descriptor(desc))
        self.head = (self.head + 1) & 0xFFFF_FFFF
        return index

    async def publish(self) -> None:
        await self.regs.write(arm.HEAD, self.head)

    async def submit(self, desc) -> int:
        index = self.place(desc)
        await self.publish()
        return index

    async def set_pool(self, channels, num_channels: int) -> None:
        """ACQ_HO_POOL: exactly these channels may be allocated."""
        words = max(1, num_channels // 32)
        for w in range(words):
            value = sum(1 << (c - 32 * w) for c in channels if 32 * w <= c < 32 * (w + 1))
            await self.regs.write(arm.ho_pool(w), value)

    async def pool_word(self, word: int) -> int:
        return await self.regs.read(arm.ho_pool(word))

    async def write_template(self, index: int, template) -> None:
        for k, value in enumerate(template.regs()):
            await self.regs.write(arm.template(index, k), value)

    async def enable_map_ring(self, base: int, size_code: int) -> None:
        r = rm.RING_MAP
        await self.regs.write(rm.reg(r, rm.BASE_LO), base & 0xFFFF_FFFF)
        await self.regs.write(rm.reg(r, rm.BASE_HI), base >> 32)
        await self.regs.write(rm.reg(r, rm.TIMEOUT), 0)
        await self.regs.write(rm.reg(r, rm.CTRL), rm.ctrl_value(size_code, 0))
        status = await self.regs.read(rm.reg(r, rm.STATUS))
        assert status & rm.STATUS_RUNNING, f"map ring not running (RING_STATUS {status:#x})"

    async def counters(self) -> dict:
        out = {}
        for name, reg in (("jobs_done", arm.JOBS_DONE), ("jobs_refused", arm.JOBS_REFUSED),
                          ("cyc_job", arm.CYC_JOB), ("cyc_mac", arm.CYC_MAC),
                          ("last", arm.LAST), ("ho_latency", arm.HO_LATENCY),
                          ("status", arm.STATUS), ("tail", arm.TAIL)):
            out[name] = await self.regs.read(reg)
        return out
