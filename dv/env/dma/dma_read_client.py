"""Read client of the results DMA (the descriptor-fetch port, AXI ID 3): issues queued read
requests (address, beat count) on rd_req, takes the answers on rd_rsp with random
back-pressure, and checks each beat: its response code is the one the memory answered for that
beat (the DMA passes RRESP through unchanged), an OKAY beat carries the memory's content, and
`last` marks the final beat of every request. A request may name the error response the test
planned for it: the memory must then have answered it on at least one beat and nothing else but
OKAY on the others. At the end, the AR bursts must cover exactly the requested beats, in
order."""

from __future__ import annotations

import collections
import random

import cocotb
import pyuvm
from cocotb.triggers import Event, RisingEdge

from env.regs import regmap as rm
from env.dma import dma_types as dt
from env.dma.rd_rsp import RdRsp


class DmaReadClient(pyuvm.uvm_component):
    """ConfigDB: "dut", "mem", "scoreboard", "seed"."""

    def build_phase(self):
        cdb = pyuvm.ConfigDB()
        self.dut = cdb.get(self, "", "dut")
        self.mem = cdb.get(self, "", "mem")
        self.sb = cdb.get(self, "", "scoreboard")
        self.rng = random.Random(cdb.get(self, "", "seed") ^ 0x2EAD)
        self.requests = collections.deque()   # (addr, beats, resp) not yet issued
        # issued, answer not complete: [addr, beats, resp, beats seen, responses seen]
        self.waiting = collections.deque()
        self.issued: list[tuple[int, int]] = []
        self.busy_prob = 0.0                  # chance of rd_rsp_ready low in a cycle
        self.beats_checked = 0
        self.error_beats = 0
        self.requests_done = 0
        self._wake = Event()

    def start_of_simulation_phase(self):
        self.dut.rd_req_valid_i.value = 0
        self.dut.rd_req_i.value = 0
        self.dut.rd_rsp_ready_i.value = 0

    def request(self, addr: int, beats: int, resp: int | None = None) -> None:
        self.requests.append((addr, beats, resp))
        self._wake.set()

    def busy(self) -> bool:
        return bool(self.requests) or bool(self.waiting)

    async def run_phase(self):
        cocotb.start_soon(self._drive())

    async def _drive(self):
        dut = self.dut
        req_valid = False
        ready = 0
        while True:
            if not req_valid and not self.requests and not self.waiting:
                dut.rd_req_valid_i.value = 0
                dut.rd_rsp_ready_i.value = 0
                self._wake.clear()
                await self._wake.wait()
            await RisingEdge(dut.clk_core_o)
            if req_valid and int(dut.rd_req_ready_o.value):
                req_valid = False
            if ready and int(dut.rd_rsp_valid_o.value):
                self._check(dt.unpack_rd_rsp(dut.rd_rsp_o.value))
            if not req_valid and self.requests:
                addr, beats, resp = self.requests.popleft()
                dut.rd_req_i.value = dt.pack_rd_req(addr, beats)
                self.waiting.append([addr, beats, resp, 0, set()])
                self.issued.append((addr, beats))
                req_valid = True
            dut.rd_req_valid_i.value = int(req_valid)
            ready = int(self.rng.random() >= self.busy_prob)
            dut.rd_rsp_ready_i.value = ready

    def _check(self, rsp: RdRsp) -> None:
        if not self.waiting:
            self.sb.fail("read response with no read request open")
        entry = self.waiting[0]
        addr, beats, resp, n, seen = entry
        want = int.from_bytes(self.mem.read(addr + 16 * n, 16), "little")
        where = f"read of {beats} beats at {addr:#012x}, beat {n}"
        given = self.mem.read_resp(addr + 16 * n)
        seen.add(given)
        if rsp.resp != given:
            self.sb.fail(f"{where}: response {rsp.resp}, the memory answered {given}")
        if given == rm.RESP_OKAY and rsp.data != want:
            self.sb.fail(f"{where}: data {rsp.data:#034x}, memory holds {want:#034x}")
        if rsp.last != (n == beats - 1):
            self.sb.fail(f"{where}: last = {rsp.last}")
        entry[3] += 1
        self.beats_checked += 1
        self.error_beats += int(given != rm.RESP_OKAY)
        if entry[3] == beats:
            if resp is not None and (resp not in seen or seen - {resp, rm.RESP_OKAY}):
                self.sb.fail(f"read of {beats} beats at {addr:#012x}: the memory answered "
                             f"{sorted(seen)}, the test planned {resp}")
            self.waiting.popleft()
            self.requests_done += 1

    def final_check(self) -> None:
        if self.busy():
            self.sb.fail(f"{len(self.waiting) + len(self.requests)} read requests not answered")
        want = [addr + 16 * b for addr, beats in self.issued for b in range(beats)]
        got = [ar.addr + 16 * b for ar in self.sb.ar_log for b in range(ar.beats)]
        if got != want:
            self.sb.fail(f"the AR bursts read {len(got)} beats, the requests asked for "
                         f"{len(want)}, or not in the requested order")
