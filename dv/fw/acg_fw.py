"""The C driver run against the simulated block: each driver call runs in a thread started by
cocotb's bridge, and the driver's bus accessors (register read and write, system-memory read
and write, delay) resume coroutines of the testbench: AXI4-Lite accesses through the register
bus (answers returned, SLVERR reported to the driver as a bus error), the system memory of the
environment, simulated time. An exception in an accessor is kept and raised after the driver
call returns, with the accessor answering the driver as an error meanwhile."""

from __future__ import annotations

import ctypes as C

from cocotb.task import bridge, resume
from cocotb.triggers import Timer

from fw import acg_lib as L

OKAY = 0


class AcgFirmware:
    """regs: an object with async read(addr) -> (resp, data) | None and write(addr, value) ->
    resp | None (the register bus); mem: read_mem(addr, n) / write_mem(addr, data) and size."""

    def __init__(self, lib: C.CDLL, regs, mem, log=None):
        self.lib = lib
        self.regs = regs
        self.mem = mem
        self.log = log
        self.dev = L.Dev()
        self.error: BaseException | None = None
        self.reg_accesses = 0
        self.mem_bytes = 0
        self.bus = L.Bus(None, L.READ_FN(self._read), L.WRITE_FN(self._write),
                         L.MEM_READ_FN(self._mem_read), L.MEM_WRITE_FN(self._mem_write),
                         L.DELAY_FN(self._delay))

    # ---- Accessors (called from the driver's thread) -----------------------------------------
    def _guard(self, fn, *args):
        try:
            return fn(*args)
        except BaseException as exc:  # kept for the caller, the driver sees an error
            if self.error is None:
                self.error = exc
            return 1

    def _read(self, _ctx, off, value):
        def go():
            got = resume(self.regs.read)(int(off))
            self.reg_accesses += 1
            if got is None or got[0] != OKAY:
                return 1
            value[0] = got[1]
            return 0
        return self._guard(go)

    def _write(self, _ctx, off, value):
        def go():
            resp = resume(self.regs.write)(int(off), int(value))
            self.reg_accesses += 1
            return 0 if resp == OKAY else 1
        return self._guard(go)

    def _mem_read(self, _ctx, addr, data, length):
        def go():
            raw = self.mem.read_mem(int(addr) % self.mem.size, int(length))
            C.memmove(data, raw, int(length))
            self.mem_bytes += int(length)
            return 0
        return self._guard(go)

    def _mem_write(self, _ctx, addr, data, length):
        def go():
            self.mem.write_mem(int(addr) % self.mem.size, C.string_at(data, int(length)))
            self.mem_bytes += int(length)
            return 0
        return self._guard(go)

    def _delay(self, _ctx, ns):
        def go():
            resume(self._sleep)(int(ns))
            return 0
        self._guard(go)

    @staticmethod
    async def _sleep(ns: int) -> None:
        await Timer(ns, "ns")

    # ---- Driver calls ------------------------------------------------------------------------
    async def call(self, name: str, *args, allow_error: bool = False) -> int:
        """One driver function in a bridged thread; its result (an error raises unless
        allow_error)."""
        self.error = None
        fn = getattr(self.lib, name)

        def run():
            return fn(*args)
        run.__qualname__ = name
        rc = await bridge(run)()
        if self.error is not None:
            raise RuntimeError(f"{name}: a bus accessor failed") from self.error
        if not allow_error:
            L.check(name, rc)
        return rc

    async def init(self) -> None:
        await self.call("acg_init", C.byref(self.dev), C.byref(self.bus))

    def __getattr__(self, name: str):
        """fw.chan_start(...) for acg_chan_start(&dev, ...)."""
        if name.startswith("_"):
            raise AttributeError(name)
        cname = f"acg_{name}"
        if cname not in L.SIGNATURES:
            raise AttributeError(name)

        async def method(*args, allow_error: bool = False):
            return await self.call(cname, C.byref(self.dev), *args, allow_error=allow_error)
        return method
