"""Driver of the memory agent: builds the subordinate the configuration names (the cooperative
AxiRam or the adversarial model) on the harness's AXI4 manager port, fills the memory with its
background, starts it, and applies the control items of the agent's sequences (configuration,
error plans, pauses)."""

from __future__ import annotations

import random

import cocotb
import pyuvm
from cocotbext.axi import AxiBus
from cocotbext.axi.memory import Memory

from agents.axi_mem.axi_adversary import AxiAdversary
from agents.axi_mem.axi_ram_responder import AxiRamResponder
from agents.axi_mem.error_plan import ErrorPlan
from env.common.signal_view import PortView


class AxiMemDriver(pyuvm.uvm_driver):
    """ConfigDB: "dut" (harness with <prefix>_* ports, clk_bus_o, rst_bus_ni), "mem_size"
    (bytes, a power of two), "axi_mem_cfg" (AxiMemCfg); optional "seed" (default the run's
    random seed), "axi_mem_prefix" (default m_axi) and "axi_mem_background" (fill with random
    bytes, default False)."""

    def build_phase(self):
        cdb = pyuvm.ConfigDB()
        self.dut = cdb.get(self, "", "dut")
        self.size = cdb.get(self, "", "mem_size")
        self.cfg = cdb.get(self, "", "axi_mem_cfg")
        seed = self._optional("seed", cocotb.RANDOM_SEED)
        self.prefix = self._optional("axi_mem_prefix", "m_axi")
        fill = self._optional("axi_mem_background", False)
        self.rng = random.Random(seed ^ 0x5EED)
        self.background = self.rng.randbytes(self.size) if fill else None
        self.plan = ErrorPlan(random.Random(seed ^ 0xE4404), self.cfg)
        self.responder = None

    def _optional(self, key, default):
        try:
            return pyuvm.ConfigDB().get(self, "", key)
        except pyuvm.UVMConfigItemNotFound:
            return default

    def connect_phase(self):
        dut = self.dut
        bus = AxiBus.from_prefix(PortView(dut), self.prefix)
        if self.cfg.adversarial:
            memory = Memory(size=self.size)
            self.responder = AxiAdversary(bus, dut.clk_bus_o, dut.rst_bus_ni, self.cfg, memory,
                                          self.plan, random.Random(self.rng.random()),
                                          self.logger)
        else:
            self.responder = AxiRamResponder(bus, dut.clk_bus_o, dut.rst_bus_ni, self.size,
                                             self.plan)
        if self.background is not None:
            self.responder.mem.write(0, self.background)

    async def run_phase(self):
        await self.responder.start()
        while True:
            item = await self.seq_item_port.get_next_item()
            self.apply(item)
            self.seq_item_port.item_done()

    def apply(self, item) -> None:
        if item.op == "cfg":
            if item.value.adversarial != self.cfg.adversarial:
                raise ValueError("the memory kind (AxiRam or adversarial) is fixed at build")
            self.cfg = item.value
            self.responder.apply_cfg(item.value)
        elif item.op == "errors":
            for error in item.value:
                if hasattr(error, "matches"):
                    self.plan.plans.append(error)
                else:
                    self.plan.windows.append(error)
        elif item.op == "pause":
            self.responder.set_pause(item.channel, item.value)
        else:
            raise ValueError(f"memory control item {item.op!r}")
