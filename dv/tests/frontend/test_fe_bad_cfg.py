"""acg_frontend refuses a bad configuration at the band enable and leaves the running path
untouched: an unsupported decimation code, a port beyond num_ports, the 4-bit format on a 2-bit
port, a port already feeding the other band, a histogram window above 12. Each refusal gives the
refused event, the band does not run, and the band that runs keeps writing the model's words.
A configuration written to a running port takes effect only at the next enable.
"""

import pyuvm
from cocotb.triggers import Timer

from env.regs import regmap as rm
from env.fe.fe_test_base import FeTestBase, fe_args
from env.rf.rf_stimulus import composite_codes

BAD_DECIM = 7


@pyuvm.test()
class FeBadCfgTest(FeTestBase):
    """Refused enables beside (handset) or before (wearable) a running band."""

    WATCHDOG_CYCLES = 4_000_000

    async def refused(self, band: int, port: int, cfg: int, what: str) -> None:
        before = self.env.evt.refused[band]
        if port < self.cfg["num_ports"]:
            await self.fe.set_cfg(port, cfg)
        await self.fe.set_band(band, True, port)
        await Timer(40 * self.rf_ps, "ps")
        assert self.env.evt.refused[band] == before + 1, f"{what}: no refused event"
        assert not self.fe.evt(band).running, f"{what}: the band runs"
        await self.fe.set_band(band, False, port)
        await Timer(10 * self.rf_ps, "ps")

    async def run_body(self):
        ports, bands = self.cfg["num_ports"], self.cfg["num_bands"]
        port_bits = self.cfg["port_sample_bits"]
        good = fe_args(decim=2, shift=9)
        i_codes, q_codes = composite_codes(21, 40000, 2, port_bits)
        good_cfg = rm.fe_cfg(**good)
        bad = [("decimation code 7", (good_cfg & ~0xE) | (BAD_DECIM << 1)),
               ("histogram window 13", (good_cfg & ~(0xF << 20)) | (13 << 20))]
        if port_bits == 2:
            bad.append(("4-bit format on a 2-bit port", good_cfg | 1))
        if bands == 1:
            # Refusals on the only band, then a good start whose words must match.
            for what, cfg in bad:
                await self.refused(0, 0, cfg, what)
            if ports < 4:
                await self.refused(0, ports, good_cfg, "port beyond num_ports")
            assert self.env.wr_mon[0].count == 0, "a refused enable wrote words"
            await self.start_and_play(0, 0, good, i_codes, q_codes, wait_done=False)
            # A configuration written while running must not change the running stream.
            await Timer(2000 * self.rf_ps, "ps")
            await self.fe.set_cfg(0, rm.fe_cfg(decim=0, shift=3))
            await self.player.wait_done(0)
        else:
            await self.start_and_play(0, 0, good, i_codes, q_codes, wait_done=False)
            await Timer(1000 * self.rf_ps, "ps")
            await self.refused(1, 0, good_cfg, "port already feeding band 0")
            for what, cfg in bad:
                await self.refused(1, 1, cfg, what)
            # Port 0's configuration rewritten while band 0 runs: no effect until re-enable.
            await self.fe.set_cfg(0, rm.fe_cfg(decim=0, shift=3))
            # A good start of band 1 from port 1 beside the running band 0.
            await self.fe.set_cfg(1, good_cfg)
            await self.fe.set_band(1, True, 1)
            await self.wait_running(1, True)
            await self.player.wait_done(0)
        await self.drain()
        assert self.fe.evt(0).running, "band 0 stopped"
        assert self.env.sb[0].matched == len(self.env.sb[0].expected)
