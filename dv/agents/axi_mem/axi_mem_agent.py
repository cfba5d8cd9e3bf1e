"""AXI4 memory agent: sequencer, driver (the subordinate the configuration names) and passive
monitor of a manager port, with the memory's backdoor and the calls tests use to steer it.

The configuration comes from the ConfigDB entry "axi_mem_cfg" (AxiMemCfg) or else from the
plusarg +axi_mem=<profile> (agents/axi_mem/axi_mem_cfg.py, PROFILES; default "plain"). The
monitor's analysis port `ap` carries every handshake (AxiXferItem) to the scoreboards. The
sequences (AxiMemCfgSeq, AxiMemErrorSeq, AxiMemPauseSeq) steer the driver through the
sequencer; the direct calls below do the same at once, for callers outside a coroutine.
Addresses of the backdoor are taken modulo the memory size, as the subordinate does.
"""

from __future__ import annotations

import random

import cocotb
import pyuvm

from agents.axi_mem import axi_mem_cfg
from agents.axi_mem.axi_mem_cfg_seq import AxiMemCfgSeq
from agents.axi_mem.axi_mem_driver import AxiMemDriver
from agents.axi_mem.axi_mem_error_seq import AxiMemErrorSeq
from agents.axi_mem.axi_mem_monitor import AxiMemMonitor
from agents.axi_mem.pauses import pause_random

CHANNELS = ("aw", "w", "b", "ar", "r")


def cfg_from_plusargs(default: str = "plain"):
    """The memory configuration a test run asks for with +axi_mem=<profile>."""
    return axi_mem_cfg.profile(cocotb.plusargs.get("axi_mem", default))


class AxiMemAgent(pyuvm.uvm_agent):
    def build_phase(self):
        super().build_phase()
        try:
            self.cfg = self.cdb_get("axi_mem_cfg")
        except pyuvm.UVMConfigItemNotFound:
            self.cfg = cfg_from_plusargs()
            self.cdb_set("axi_mem_cfg", self.cfg)
        self.seqr = pyuvm.uvm_sequencer("seqr", self)
        self.driver = AxiMemDriver("driver", self)
        self.monitor = AxiMemMonitor("monitor", self)

    def connect_phase(self):
        self.driver.seq_item_port.connect(self.seqr.seq_item_export)
        self.ap = self.monitor.ap
        self.logger.info(f"memory {self.cfg.describe()}")

    # ---- State of the subordinate --------------------------------------------------------------
    @property
    def responder(self):
        return self.driver.responder

    @property
    def plan(self):
        return self.driver.plan

    @property
    def size(self) -> int:
        return self.driver.size

    @property
    def background(self) -> bytes | None:
        return self.driver.background

    @property
    def adversarial(self) -> bool:
        return self.driver.cfg.adversarial

    @property
    def stats(self):
        return self.responder.stats

    @property
    def violations(self) -> list[str]:
        return self.responder.violations

    def summary(self) -> str:
        """What the subordinate did: orderings used and errors given."""
        parts = [f"{k} {v}" for k, v in sorted(self.stats.items())]
        parts.append(f"errors given: {self.plan.count(True)} write, {self.plan.count(False)} "
                     f"read")
        return ", ".join(parts)

    def check_phase(self):
        assert not self.violations, f"{self.get_full_name()}: {self.violations[0]}"

    # ---- Sequences -----------------------------------------------------------------------------
    async def configure(self, cfg) -> None:
        await AxiMemCfgSeq("cfg", cfg).start(self.seqr)

    async def plan_errors(self, errors) -> None:
        await AxiMemErrorSeq("errors", errors).start(self.seqr)

    # ---- Errors --------------------------------------------------------------------------------
    def plan_error(self, plan) -> None:
        """A PlannedError: chosen bursts answer an error."""
        self.plan.plans.append(plan)

    def add_error_window(self, window) -> None:
        """An ErrorWindow: bursts touching an address range answer an error."""
        self.plan.windows.append(window)

    @property
    def plans(self) -> list:
        return self.plan.plans

    @property
    def windows(self) -> list:
        return self.plan.windows

    @property
    def given(self) -> list:
        return self.plan.given

    @property
    def errors_given(self) -> list:
        return self.plan.errors_given

    def read_resp(self, addr: int) -> int:
        """The response the subordinate gave to the next unread beat at this beat address."""
        queue = self.responder.read_beat_resp.get(addr - addr % 16)
        return queue.popleft() if queue else 0

    # ---- Withholding ---------------------------------------------------------------------------
    def set_pause(self, channel: str, generator) -> None:
        """Drive a channel's pause from a generator of booleans (None: never paused). AW, W and
        AR pauses hold the ready low; B and R pauses hold back the response."""
        self.responder.set_pause(channel, generator)

    def set_pause_all(self, make) -> None:
        """make(channel_name) -> generator or None, for every channel."""
        for name in CHANNELS:
            self.set_pause(name, make(name))

    def set_backpressure(self, seed: int, busy: float) -> None:
        """Pause every channel with probability busy per cycle (0 removes the pauses)."""
        rng = random.Random(seed)
        self.set_pause_all(lambda ch: pause_random(random.Random(rng.random()), busy)
                           if busy > 0 else None)

    # ---- Backdoor ------------------------------------------------------------------------------
    def read(self, addr: int, length: int) -> bytes:
        return bytes(self.responder.mem.read(addr % self.size, length))

    def write(self, addr: int, data: bytes) -> None:
        self.responder.mem.write(addr % self.size, data)

    def read_mem(self, addr: int, length: int) -> bytes:
        return self.read(addr, length)

    def write_mem(self, addr: int, data: bytes) -> None:
        self.write(addr, data)

    def untouched(self, addr: int, length: int) -> bool:
        addr %= self.size
        return self.read(addr, length) == self.background[addr:addr + length]
