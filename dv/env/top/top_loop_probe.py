"""Read-only probe of the correlator lanes' epoch output and loop-update input at the top level
(interfaces page, "Correlator lane": epoch_out_valid_o, epoch_out_ready_i, epoch_out_o and
loop_upd_valid_i, loop_upd_ready_o, loop_upd_i of u_dut.gen_lane[l].u_lane). It samples
every lane at each falling core-clock edge between start() and stop(), so that an event is
stamped with the cycle it took place in, and drives nothing.

An epoch closes when its lane first offers it (epoch_out_valid_o with the epoch's channel,
run generation and index); its NCO write-back is the handshake of the loop update of that
channel and generation whose target is the epoch's index + 2 (the update computed from the
epoch, architecture page, "Timing contract"). latency() pairs the two."""

from __future__ import annotations

import cocotb
import pyuvm
from cocotb.triggers import FallingEdge
from cocotb.utils import get_sim_time

from env.common.core_types import CoreTypes

TARGET_AHEAD = 2   # the update from epoch e targets boundary e + 2


class TopLoopProbe(pyuvm.uvm_component):
    """ConfigDB: "dut", "tb_cfg". closes[(chan, gen, epoch)] and writes[(chan, gen, target)]
    hold the cycles; offers counts the cycles some lane offered an epoch."""

    def build_phase(self):
        cdb = pyuvm.ConfigDB()
        self.dut = cdb.get(self, "", "dut")
        self.tb_cfg = cdb.get(self, "", "tb_cfg")
        cfg = self.tb_cfg.cfg
        self.nl = cfg["num_lanes"]
        self.types = CoreTypes(cfg)
        self.closes: dict[tuple, int] = {}
        self.writes: dict[tuple, int] = {}
        self.duplicates: list[str] = []
        self.running = False
        self.task = None

    def cycle(self) -> int:
        return int(get_sim_time("ps")) // self.tb_cfg.core_ps

    def start(self) -> None:
        if not self.running:
            self.running = True
            self.task = cocotb.start_soon(self._sample())

    def stop(self) -> None:
        self.running = False

    async def _sample(self) -> None:
        lanes = [self.dut.u_dut.gen_lane[lane].u_lane for lane in range(self.nl)]
        clk = self.dut.clk_core_o
        epoch_out = self.types.epoch_out
        loop_upd = self.types.loop_upd
        while self.running:
            await FallingEdge(clk)
            now = self.cycle()
            for u in lanes:
                if int(u.epoch_out_valid_o.value):
                    ep = epoch_out.unpack(int(u.epoch_out_o.value))
                    key = (int(ep["chan"]), int(ep["gen"]), int(ep["epoch_idx"]))
                    self.closes.setdefault(key, now)
                if int(u.loop_upd_valid_i.value) and int(u.loop_upd_ready_o.value):
                    upd = loop_upd.unpack(int(u.loop_upd_i.value))
                    key = (int(upd["chan"]), int(upd["gen"]), int(upd["target_epoch"]))
                    if key in self.writes:
                        self.duplicates.append(f"update {key} written at cycles "
                                               f"{self.writes[key]} and {now}")
                    self.writes.setdefault(key, now)

    def latency(self) -> list[tuple]:
        """(chan, gen, epoch, close cycle, write-back cycle or None) of every closed epoch."""
        out = []
        for (chan, gen, epoch), close in sorted(self.closes.items()):
            wb = self.writes.get((chan, gen, (epoch + TARGET_AHEAD) & 0xFFFF_FFFF))
            out.append((chan, gen, epoch, close, wb))
        return out
