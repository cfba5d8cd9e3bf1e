"""Steps shared by the acg_top tests that run the C driver: a mixin placed before the test's
base class (class T(DriverSteps, TopTrackTestBase)). connect_driver() builds and loads the
driver's library into the run folder and attaches an AcgFirmware on the register bus and the
system memory, with a DriverHost as the test's host; start_band() programs the port from the
FE_CFG word the bases compute (its fields read from the register description) and starts the
band through the driver."""

from __future__ import annotations

import ctypes as C
import os
import pathlib

from env.regs.regs_bus import RegsBus
from fw import acg_lib as L
from fw.acg_fw import AcgFirmware
from fw.driver_host import DriverHost
from ral import rdl_map


class DriverSteps:
    def connect_driver(self) -> None:
        lib_path = L.build(pathlib.Path(os.getcwd()) / "sw" / "libacg_drv.so")
        self.lib = L.load(lib_path)
        self.fw = AcgFirmware(self.lib, RegsBus(self.env.regs), self.env.mem)
        self.host = DriverHost(self.fw)
        self.fe_fields = rdl_map.by_path(self.cfg_name)["fe.PORT[0].FE_CFG"].fields

    async def start_band(self, band: int, port: int, fe_cfg: int) -> None:
        fields = {f.name: (fe_cfg & f.mask) >> f.lsb for f in self.fe_fields}
        await self.fw.port_config(port, C.byref(L.fill(L.PortCfg, fields)))
        await self.fw.band_start(band, port)
