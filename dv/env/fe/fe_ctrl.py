"""Core-side controls of the front-end unit harness: FE_CFG and BAND_CTRL levels and one-cycle
clear pulses, driven on the falling edge of the core clock, with Python copies of the vectors
so that controls of different ports never overwrite each other."""

from __future__ import annotations

from cocotb.triggers import FallingEdge

from env.fe import fe_types as ft
from env.fe.band_evt import BandEvt
from env.fe.fe_stat import FeStat


class FeCtrl:
    def __init__(self, dut, num_ports: int, num_bands: int):
        self.dut = dut
        self.cfg = [0x80] * num_ports
        self.clr = [0] * num_ports
        self.band = [0] * num_bands
        self.num_ports = num_ports
        self.num_bands = num_bands
        self._apply()

    def _apply(self):
        self.dut.fe_cfg_i.value = ft.pack_array(self.cfg, ft.FE_CFG_BITS)
        self.dut.fe_clr_i.value = ft.pack_array(self.clr, ft.FE_CLR_BITS)
        self.dut.band_ctrl_i.value = ft.pack_array(self.band, ft.BAND_CTRL_BITS)

    async def set_cfg(self, port: int, value: int) -> None:
        await FallingEdge(self.dut.clk_core_o)
        self.cfg[port] = value
        self._apply()

    async def set_band(self, band: int, enable: bool, port: int) -> None:
        await FallingEdge(self.dut.clk_core_o)
        self.band[band] = ft.band_ctrl(enable, port)
        self._apply()

    async def set_hold(self, port: int, hold: bool) -> None:
        await FallingEdge(self.dut.clk_core_o)
        self.clr[port] = (self.clr[port] & ~4) | (4 if hold else 0)
        self._apply()

    async def pulse_clear(self, port: int, fifo_overflow=False, captured=False) -> None:
        """One core cycle of the W1C clear requests."""
        await FallingEdge(self.dut.clk_core_o)
        hold = self.clr[port] & 4
        self.clr[port] = hold | ft.fe_clr(False, fifo_overflow, captured)
        self._apply()
        await FallingEdge(self.dut.clk_core_o)
        self.clr[port] = hold
        self._apply()

    def stat(self, port: int) -> FeStat:
        value = int(self.dut.fe_stat_o.value)
        return FeStat.decode((value >> (ft.FE_STAT_BITS * port))
                             & ((1 << ft.FE_STAT_BITS) - 1))

    def evt(self, band: int) -> BandEvt:
        value = int(self.dut.band_evt_o.value)
        return BandEvt.decode((value >> (ft.BAND_EVT_BITS * band)) & 0b111)

    def decim(self, band: int) -> int:
        return (int(self.dut.band_decim_o.value) >> (6 * band)) & 0x3F
