"""Cycle watchdog component: fails the test when it runs longer than a budget of clock cycles.

The budget is converted to simulated time with the clock's period, so that the watchdog costs
one timer instead of a Python wake-up per cycle of a fast clock.
"""

import cocotb
import pyuvm
from cocotb.triggers import Timer


class CycleWatchdog(pyuvm.uvm_component):
    """Set max_cycles and period_ps (ConfigDB keys "watchdog_cycles" and "watchdog_period_ps",
    or attributes before run_phase); the test fails at the end of the budget."""

    def build_phase(self):
        self.max_cycles = pyuvm.ConfigDB().get(self, "", "watchdog_cycles")
        self.period_ps = pyuvm.ConfigDB().get(self, "", "watchdog_period_ps")
        self.expired = False

    async def run_phase(self):
        cocotb.start_soon(self._expire())

    async def _expire(self):
        await Timer(self.max_cycles * self.period_ps, "ps")
        self.expired = True
        self.logger.error(f"watchdog: test still running after {self.max_cycles} cycles")
        raise AssertionError(f"watchdog: test still running after {self.max_cycles} cycles")
