"""Observation of a harness's AXI4 manager port for the memory agent's monitor (the results-DMA
harness and the acg_top harness): the harness counts every AW, W, B, AR and R handshake next to
a copy of its payload and its bus cycle (xfer_count_o, xfer_cycle_o, aw_mon_o, w_*_mon_o,
b_mon_o, ar_mon_o, r_*_mon_o; the address and B payloads packed as the acg AXI4 structs), so the
monitor wakes once per handshake, not once per cycle. Within one edge the channels are handed
on in the order AW, W, B, AR, R. A counter that moved by more than one between two wake-ups
means a handshake was missed, which fails the test."""

from __future__ import annotations

import cocotb
from cocotb.simtime import get_sim_time
from cocotb.triggers import Timer

from env.dma import dma_types as dt

KINDS = ("aw", "w", "b", "ar", "r")


class AxiCountTap:
    def __init__(self, dut):
        self.dut = dut
        self.errors: list[str] = []

    async def run(self, publish) -> None:
        # The counters start from their random initial state and are cleared by an initial
        # block at time 0: watch them from just after.
        await Timer(1, "ns")
        cocotb.start_soon(self._watch(publish))

    @staticmethod
    def _field(vector, index: int) -> int:
        return (int(vector.value) >> (32 * index)) & dt.MASK32

    async def _watch(self, publish):
        dut = self.dut
        counters = dut.xfer_count_o
        last = [self._field(counters, k) for k in range(len(KINDS))]
        while True:
            await counters.value_change
            for k, kind in enumerate(KINDS):
                now = self._field(counters, k)
                if now == last[k]:
                    continue
                if now != last[k] + 1:
                    message = f"transfer monitor: {kind} count moved from {last[k]} to {now}"
                    self.errors.append(message)
                    raise AssertionError(message)
                last[k] = now
                publish(kind, self._field(dut.xfer_cycle_o, k), get_sim_time("ps"),
                        self._payload(kind))

    def _payload(self, kind: str) -> dict:
        dut = self.dut
        if kind in ("aw", "ar"):
            ax = dt.unpack_axi_addr((dut.aw_mon_o if kind == "aw" else dut.ar_mon_o).value)
            return {"id": ax.id, "addr": ax.addr, "len": ax.len, "size": ax.size,
                    "burst": ax.burst, "lock": ax.lock, "cache": ax.cache, "prot": ax.prot,
                    "qos": ax.qos}
        if kind == "w":
            return {"last": int(dut.w_last_mon_o.value), "strb": int(dut.w_strb_mon_o.value)}
        if kind == "b":
            bid, resp = dt.unpack_axi_b(dut.b_mon_o.value)
            return {"id": bid, "resp": resp}
        return {"id": int(dut.r_id_mon_o.value), "resp": int(dut.r_resp_mon_o.value),
                "last": int(dut.r_last_mon_o.value)}
