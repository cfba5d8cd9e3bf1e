"""Control of the harness's RF playback (acg_tb_rf_player): one Python copy of each control
vector, so that agents of different ports never overwrite each other's bits."""

from __future__ import annotations

import os

import numpy as np
from cocotb.triggers import Edge, First, Timer

VALID_BIT = 1 << 8


class RfPlayerCtrl:
    """Drives play_load_i, play_start_i and play_entries_i of a harness and reads
    play_count_o and play_done_o."""

    def __init__(self, dut, num_ports: int, directory: str | None = None):
        self.dut = dut
        self.num_ports = num_ports
        self.directory = os.getcwd() if directory is None else directory
        self.load = 0
        self.start = 0
        self.entries = [0] * num_ports
        self.dut.play_load_i.value = 0
        self.dut.play_start_i.value = 0
        self._write_entries()

    def _write_entries(self):
        value = 0
        for p, n in enumerate(self.entries):
            value |= (n & 0xFFFFFFFF) << (32 * p)
        self.dut.play_entries_i.value = value

    @staticmethod
    def entries_of(i_codes, q_codes, valid=None) -> np.ndarray:
        """Player entries: [8] valid, [7:4] I code, [3:0] Q code."""
        i_codes = np.asarray(i_codes, dtype=np.uint32) & 0xF
        q_codes = np.asarray(q_codes, dtype=np.uint32) & 0xF
        if valid is None:
            valid = np.ones(len(i_codes), dtype=bool)
        valid = np.asarray(valid, dtype=bool)
        entries = (i_codes << 4) | q_codes | VALID_BIT
        return np.where(valid, entries, 0).astype(np.uint32)

    def file_name(self, port: int) -> str:
        return os.path.join(self.directory, f"rf_port{port}.hex")

    async def load_entries(self, port: int, entries: np.ndarray) -> None:
        """Write the port's file and make the player read it."""
        np.savetxt(self.file_name(port), np.asarray(entries, dtype=np.uint32), fmt="%03x")
        self.entries[port] = len(entries)
        self._write_entries()
        self.load ^= 1 << port
        self.dut.play_load_i.value = self.load
        await Timer(1, "ns")

    def set_start(self, port: int, level: bool) -> None:
        if level:
            self.start |= 1 << port
        else:
            self.start &= ~(1 << port)
        self.dut.play_start_i.value = self.start

    def played(self, port: int) -> int:
        return (int(self.dut.play_count_o.value) >> (32 * port)) & 0xFFFFFFFF

    def done(self, port: int) -> bool:
        return bool((int(self.dut.play_done_o.value) >> port) & 1)

    async def wait_stopped(self, port: int) -> None:
        """Until the player has seen start low at an edge of its clock (count back to 0, done
        low), so that the next rising start restarts it; a start pulsed low between two sample
        clock edges would go unseen."""
        while self.played(port) != 0 or self.done(port):
            await First(self.dut.play_count_o.value_change, self.dut.play_done_o.value_change)

    async def wait_done(self, port: int) -> None:
        while not self.done(port):
            await Edge(self.dut.play_done_o)
