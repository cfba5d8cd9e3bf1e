"""Memory agent of the acquisition unit's DMA read client: takes read requests with random
back-pressure, answers each in order after a random latency with its beats from AcqMem, with
random gaps between beats, and with the response code of an injected error rule. Every served
request goes to analysis port `ap` (AcqRdItem) when its last beat has been taken.

Timing: inputs are driven at the falling clock edge and handshakes judged at the rising edge
from the harness's delayed outputs (the values the unit presented at that edge)."""

from __future__ import annotations

import collections
import random

import cocotb
import pyuvm
from cocotb.triggers import Event, FallingEdge, RisingEdge

from env.acq.acq_rd_item import AcqRdItem


class AcqMemAgent(pyuvm.uvm_component):
    """ConfigDB: "dut", "acq_mem" (AcqMem), "seed". Knobs (attributes): lat_min, lat_max
    (cycles from the request to the first beat), req_stall (chance of ready low per cycle),
    rsp_gap (chance of a cycle without a beat), max_outstanding."""

    def build_phase(self):
        cdb = pyuvm.ConfigDB()
        self.dut = cdb.get(self, "", "dut")
        self.mem = cdb.get(self, "", "acq_mem")
        self.rng = random.Random(cdb.get(self, "", "seed") ^ 0x3E3)
        self.ap = pyuvm.uvm_analysis_port("ap", self)
        self.lat_min = 4
        self.lat_max = 12
        self.req_stall = 0.0
        self.rsp_gap = 0.0
        self.max_outstanding = 4
        self.pending: collections.deque = collections.deque()  # [item, ready_cycle]
        self.served: list[AcqRdItem] = []
        self.generation = 0
        self.armed = False  # set by the first reset (flush)
        self._wake = Event()

    def start_of_simulation_phase(self):
        dut = self.dut
        dut.dma_rd_req_ready_i.value = 0
        dut.dma_rd_rsp_valid_i.value = 0
        dut.dma_rd_rsp_data_i.value = 0
        dut.dma_rd_rsp_resp_i.value = 0
        dut.dma_rd_rsp_last_i.value = 0

    async def run_phase(self):
        cocotb.start_soon(self._requests())
        cocotb.start_soon(self._responses())

    def busy(self) -> bool:
        return bool(self.pending)

    def flush(self) -> None:
        """A reset of the unit: requests in flight are forgotten. The first one also arms the
        agent: under random initial state the unit's request valid may be 1 before the first
        reset reaches its flops, and a request taken then would be answered after the reset."""
        self.armed = True
        self.pending.clear()
        self.generation += 1
        self.dut.dma_rd_rsp_valid_i.value = 0

    def cycle(self) -> int:
        return int(self.dut.cycle_o.value)

    async def _requests(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk_o)
            if not int(dut.dma_rd_req_valid_o.value):
                dut.dma_rd_req_ready_i.value = 0
                await RisingEdge(dut.dma_rd_req_valid_o)
                continue
            ready = self.armed and int(dut.rst_ni.value) == 1 and \
                len(self.pending) < self.max_outstanding and self.rng.random() >= self.req_stall
            dut.dma_rd_req_ready_i.value = int(ready)
            await RisingEdge(dut.clk_o)
            if ready and int(dut.dma_rd_req_valid_o.value):
                addr = int(dut.dma_rd_req_addr_o.value)
                beats = int(dut.dma_rd_req_beats_o.value)
                item = AcqRdItem(addr=addr, beats=beats, cycle=self.cycle())
                rule = self.mem.error_for(addr)
                if rule is not None:
                    item.resp = rule.resp
                    item.err_beat = rule.beat
                latency = self.rng.randint(self.lat_min, self.lat_max)
                self.pending.append([item, item.cycle + latency])
                self._wake.set()

    async def _responses(self):
        dut = self.dut
        while True:
            if not self.pending:
                dut.dma_rd_rsp_valid_i.value = 0
                self._wake.clear()
                await self._wake.wait()
                await FallingEdge(dut.clk_o)
            entry = self.pending[0]
            item, ready_cycle = entry
            generation = self.generation
            beat = 0
            while beat < item.beats:
                if self.generation != generation:
                    break
                if self.cycle() < ready_cycle or self.rng.random() < self.rsp_gap:
                    dut.dma_rd_rsp_valid_i.value = 0
                    await RisingEdge(dut.clk_o)
                    await FallingEdge(dut.clk_o)
                    continue
                data = int.from_bytes(self.mem.read(item.addr + 16 * beat, 16), "little")
                resp = 0
                if item.resp and (item.err_beat is None or item.err_beat == beat):
                    resp = item.resp
                dut.dma_rd_rsp_valid_i.value = 1
                dut.dma_rd_rsp_data_i.value = data
                dut.dma_rd_rsp_resp_i.value = resp
                dut.dma_rd_rsp_last_i.value = int(beat == item.beats - 1)
                await RisingEdge(dut.clk_o)
                if int(dut.dma_rd_rsp_ready_o.value) and self.generation == generation:
                    beat += 1
                await FallingEdge(dut.clk_o)
            dut.dma_rd_rsp_valid_i.value = 0
            if self.generation != generation:
                continue
            self.pending.popleft()
            item.done_cycle = self.cycle()
            self.served.append(item)
            self.ap.write(item)
