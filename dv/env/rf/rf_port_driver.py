"""Driver of the RF-port agent: hands each block of codes to the harness playback in one file
and starts it, so that no Python runs per sample."""

import numpy as np
import pyuvm

from env.rf.rf_player_ctrl import RfPlayerCtrl


class RfPortDriver(pyuvm.uvm_driver):
    """Needs cfg (RfPortConfig) and ctrl (RfPlayerCtrl) before run_phase. Each item is loaded,
    played from its first entry and, when item.wait_done is set, waited for. played counts the
    samples handed to the port since the last reset_count() (the port count of the next item's
first sample, when every item is played to its end)."""

    def build_phase(self):
        self.cfg = None
        self.ctrl = None
        self.played = 0
        self.played_before = 0

    def reset_count(self) -> None:
        """The port was reset: its sample count restarts."""
        self.played = 0
        self.played_before = 0

    def check_codes(self, item) -> None:
        """Codes must fit the pins, and a narrower code keeps the unused low pins at zero."""
        limit = 1 << self.cfg.port_bits
        unused = (1 << (self.cfg.port_bits - self.cfg.code_bits)) - 1
        i_codes, q_codes = item.valid_codes()
        for name, codes in (("I", i_codes), ("Q", q_codes)):
            if np.any(codes >= limit):
                raise ValueError(f"port {self.cfg.port}: {name} code beyond {limit - 1}")
            if np.any(codes & unused):
                raise ValueError(f"port {self.cfg.port}: {name} code uses an unused pin")

    async def run_phase(self):
        while True:
            item = await self.seq_item_port.get_next_item()
            self.check_codes(item)
            port = self.cfg.port
            self.ctrl.set_start(port, False)
            entries = RfPlayerCtrl.entries_of(item.i_codes, item.q_codes, item.valid)
            await self.ctrl.load_entries(port, entries)
            await self.ctrl.wait_stopped(port)
            self.ctrl.set_start(port, True)
            self.played_before = self.played
            self.played += len(item.valid_codes()[0])
            if item.wait_done:
                await self.ctrl.wait_done(port)
            self.seq_item_port.item_done()
