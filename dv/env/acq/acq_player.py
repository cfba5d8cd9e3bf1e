"""Sample-player agent: builds the words of each band from integer I and Q samples, writes them
to the harness player's file (acq_play_b<b>.hex), and drives the player's start, limit and
rate and the band's run state. It keeps the band samples by absolute band sample index (the
buffer's write index restarts at 0 at each band start), which is what the reference model
reads."""

from __future__ import annotations

import numpy as np
import pyuvm
from cocotb.triggers import ClockCycles, RisingEdge

from acg_model import sbuf as msbuf

SAMPLES_PER_WORD = 8


class AcqPlayer(pyuvm.uvm_component):
    """ConfigDB: "dut", "acg_cfg"."""

    def build_phase(self):
        cdb = pyuvm.ConfigDB()
        self.dut = cdb.get(self, "", "dut")
        self.cfg = cdb.get(self, "", "acg_cfg")
        self.nb = self.cfg["num_bands"]
        self.comp_bits = self.cfg["sbuf_comp_bits"]
        self.depth = 16384
        self.samples = {b: np.zeros(0, dtype=np.complex128) for b in range(self.nb)}
        self._load = [0] * self.nb
        self._start = [0] * self.nb
        self._run = [0] * self.nb
        self._limit = [0] * self.nb
        self._period = [1] * self.nb

    def start_of_simulation_phase(self):
        dut = self.dut
        dut.band_run_i.value = 0
        dut.play_load_i.value = 0
        dut.play_start_i.value = 0
        dut.play_limit_i.value = 0
        dut.play_period_i.value = 0

    def _drive(self) -> None:
        dut = self.dut
        dut.band_run_i.value = sum(v << b for b, v in enumerate(self._run))
        dut.play_load_i.value = sum(v << b for b, v in enumerate(self._load))
        dut.play_start_i.value = sum(v << b for b, v in enumerate(self._start))
        dut.play_limit_i.value = sum(v << (32 * b) for b, v in enumerate(self._limit))
        dut.play_period_i.value = sum(v << (16 * b) for b, v in enumerate(self._period))

    async def load(self, band: int, i, q) -> None:
        """Samples of the band from index 0 (a multiple of eight, at most the player's depth)."""
        i = np.asarray(i, dtype=np.int64)
        q = np.asarray(q, dtype=np.int64)
        if len(i) % SAMPLES_PER_WORD or len(i) > SAMPLES_PER_WORD * self.depth:
            raise ValueError(f"{len(i)} samples: a multiple of 8, at most {8 * self.depth}")
        words = msbuf.pack_words(i, q, self.comp_bits)
        digits = -(-2 * self.comp_bits * SAMPLES_PER_WORD // 4)
        with open(f"acq_play_b{band}.hex", "w") as fh:
            fh.write("\n".join(f"{w:0{digits}x}" for w in words) + "\n")
        self.samples[band] = i + 1j * q
        self._load[band] ^= 1
        self._drive()
        await ClockCycles(self.dut.clk_o, 2)

    async def start(self, band: int, limit_words: int = 0, period: int = 1) -> None:
        """Band start (running, write index back to 0) and playback from word 0."""
        self._run[band] = 1
        self._start[band] = 0
        self._limit[band] = limit_words
        self._period[band] = period
        self._drive()
        await RisingEdge(self.dut.clk_o)
        self._start[band] = 1
        self._drive()
        await RisingEdge(self.dut.clk_o)

    def release(self, band: int, words: int) -> None:
        """Let the player write up to `words` words in all."""
        self._limit[band] = words
        self._drive()

    def release_samples(self, band: int, samples: int) -> None:
        self.release(band, -(-samples // SAMPLES_PER_WORD))

    def set_period(self, band: int, period: int) -> None:
        self._period[band] = period
        self._drive()

    def stop_band(self, band: int) -> None:
        """The band stops (band_run low); the player holds."""
        self._run[band] = 0
        self._start[band] = 0
        self._drive()

    def played(self, band: int) -> int:
        return (int(self.dut.played_o.value) >> (32 * band)) & 0xFFFF_FFFF

    def wr_idx(self, band: int) -> int:
        raw = int(self.dut.band_status_o.value) >> (49 * band)
        return raw & ((1 << 48) - 1)

    async def wait_written(self, band: int, samples: int, limit_cycles: int = 200_000) -> None:
        """Until the band's write index has reached `samples`."""
        for _ in range(0, limit_cycles, 32):
            if self.wr_idx(band) >= samples:
                return
            await ClockCycles(self.dut.clk_o, 32)
        raise AssertionError(f"band {band}: write index {self.wr_idx(band)} has not reached "
                             f"{samples} within {limit_cycles} cycles")

    def band_samples(self) -> dict:
        return dict(self.samples)
