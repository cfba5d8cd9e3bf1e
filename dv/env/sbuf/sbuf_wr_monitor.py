"""Passive monitor of one band's write stream, read at the write inputs of the band's sample
buffer (gen_band[b].u_sbuf at the top, or a unit harness's band writer outputs).

Sampling: the stream is registered in the core domain, so its value between two rising edges is
the one the buffer takes at the next edge; the monitor reads it at the falling edge. It wakes
only while valid is high, so the sparse stream of a band costs little Python time. Nothing is
recorded before the first complete reset (the random initial state may show a valid), so the
monitor waits for the reset input to fall and rise once.
"""

from __future__ import annotations

import pyuvm
from cocotb.triggers import Edge, FallingEdge, RisingEdge
from cocotb.utils import get_sim_time

from env.sbuf.band_word import BandWord
from env.common.bit_handle import BitHandle


class SbufWrMonitor(pyuvm.uvm_monitor):
    """ConfigDB: "band" (index), "wr_handles" (clk, valid, sos, word handles) and "wr_reset"
    (the active-low reset input of the harness's core domain)."""

    def build_phase(self):
        self.band = pyuvm.ConfigDB().get(self, "", "band")
        self.clk, self.valid, self.sos, self.word = pyuvm.ConfigDB().get(self, "", "wr_handles")
        self.rst = pyuvm.ConfigDB().get(self, "", "wr_reset")
        self.ap = pyuvm.uvm_analysis_port("ap", self)
        self.count = 0
        self.starts = 0
        self._index = 0

    async def _wait_valid(self):
        """Until valid is high; a field of a wider vector is watched through the vector."""
        if isinstance(self.valid, BitHandle):
            while not int(self.valid.value):
                await Edge(self.valid.handle)
        elif not int(self.valid.value):
            await RisingEdge(self.valid)

    async def run_phase(self):
        await FallingEdge(self.rst)
        await RisingEdge(self.rst)
        while True:
            await self._wait_valid()
            await FallingEdge(self.clk)
            while int(self.valid.value):
                sos = bool(int(self.sos.value))
                if sos:
                    self._index = 0
                    self.starts += 1
                item = BandWord(self.band, self._index, sos, int(self.word.value),
                                get_sim_time("ps"))
                self._index += 1
                self.count += 1
                self.ap.write(item)
                await FallingEdge(self.clk)
