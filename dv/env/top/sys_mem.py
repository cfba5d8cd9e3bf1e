"""System memory of the AXI4 manager port: cocotbext-axi's AxiRam with error windows (SLVERR or
DECERR on writes or reads that touch an address range) and back-pressure generators on every
channel."""

from __future__ import annotations

import logging
import random

import pyuvm
from cocotbext.axi import AxiBus, AxiRam, AxiResp

from env.top.error_window import ErrorWindow
from env.top.injected import _Injected
from env.common.signal_view import PortView


def pause_pattern(rng: random.Random, busy: float):
    """Endless back-pressure pattern: True (pause) with probability busy."""
    while True:
        yield rng.random() < busy


class SysMem(pyuvm.uvm_component):
    """ConfigDB: "dut" (harness with m_axi_* ports, clk_bus_o, rst_bus_ni), "mem_size" (bytes).
    add_error_window() plans error responses; set_backpressure() pauses the channels."""

    def build_phase(self):
        self.dut = pyuvm.ConfigDB().get(self, "", "dut")
        self.size = pyuvm.ConfigDB().get(self, "", "mem_size")
        self.windows: list[ErrorWindow] = []
        self.errors_given: list[tuple[str, int, int]] = []
        self.ram = None
        self._decerr_write = False

    def connect_phase(self):
        bus = AxiBus.from_prefix(PortView(self.dut), "m_axi")
        self.ram = AxiRam(bus, self.dut.clk_bus_o, self.dut.rst_bus_ni,
                          reset_active_level=False, size=self.size)
        for iface in (self.ram.write_if, self.ram.read_if):
            iface.log.setLevel(logging.WARNING)
        self._hook_errors()

    # ---- Error injection ---------------------------------------------------------------------
    def add_error_window(self, window: ErrorWindow) -> None:
        self.windows.append(window)

    def _take(self, kind: str, addr: int, length: int) -> ErrorWindow | None:
        for window in self.windows:
            wanted = window.writes if kind == "write" else window.reads
            if wanted and window.count != 0 and window.hits(addr, length):
                if window.count is not None:
                    window.count -= 1
                self.errors_given.append((kind, addr, int(window.resp)))
                return window
        return None

    def _hook_errors(self) -> None:
        wr = self.ram.write_if
        rd = self.ram.read_if
        base_write = wr._write
        base_read = rd._read
        base_b_send = wr.b_channel.send
        base_r_send = rd.r_channel.send
        mem = self

        async def write(address, data):
            window = mem._take("write", address, len(data))
            if window is not None:
                mem._decerr_write = window.resp == AxiResp.DECERR
                raise _Injected()
            await base_write(address, data)

        async def b_send(b):
            if mem._decerr_write and int(b.bresp) == AxiResp.SLVERR:
                b.bresp = AxiResp.DECERR
                mem._decerr_write = False
            await base_b_send(b)

        read_decerr = {"flag": False}

        async def read(address, length):
            window = mem._take("read", address, length)
            if window is not None:
                read_decerr["flag"] = window.resp == AxiResp.DECERR
                raise _Injected()
            return await base_read(address, length)

        async def r_send(r):
            if read_decerr["flag"] and int(r.rresp) == AxiResp.SLVERR:
                r.rresp = AxiResp.DECERR
                if int(getattr(r, "rlast", 1)):
                    read_decerr["flag"] = False
            await base_r_send(r)

        wr._write = write
        rd._read = read
        wr.b_channel.send = b_send
        rd.r_channel.send = r_send

    # ---- Back-pressure -----------------------------------------------------------------------
    def set_backpressure(self, seed: int, busy: float) -> None:
        """Pause AW, W, B, AR and R with probability busy per cycle (0 removes the pauses)."""
        rng = random.Random(seed)
        channels = (self.ram.write_if.aw_channel, self.ram.write_if.w_channel,
                    self.ram.write_if.b_channel, self.ram.read_if.ar_channel,
                    self.ram.read_if.r_channel)
        for channel in channels:
            if busy > 0:
                channel.set_pause_generator(pause_pattern(rng, busy))
            else:
                # Clearing the generator leaves the pause at its last value: release it.
                channel.clear_pause_generator()
                channel.pause = False

    # ---- Memory access -----------------------------------------------------------------------
    def read_mem(self, addr: int, length: int) -> bytes:
        return self.ram.read(addr, length)

    def write_mem(self, addr: int, data: bytes) -> None:
        self.ram.write(addr, data)
