"""acg_top sample path end to end: composite signals from the model on several ports, each
band's buffer writes checked word for word against the front-end model.

Handset: band 0 from port 0 (4-bit format, decimation code from +decim, default 2: D = 4,
20.46 Msps), band 1 from port 2 (the 2-bit format on the 4-bit port, D = 10); ports 1 and 3
play composite signals of their own that no band reads. Wearable: band 0 from port 0 (2-bit).
Plusargs +band0_port, +band1_port, +band1_fmt (4-bit codes on its port) and +band1_blank_thr
(pulse blanking on band 1, window 6) move the bands to other ports. The bands start before
playback, so START_TAG places the stream in the played block (within a few samples of the
enable); WR_IDX must count the words written and BLANK_COUNT the model's blanked samples.
"""

import cocotb
import pyuvm

import acg_model.params as mp
from env.regs import regmap as rm
from env.top.top_test_base import TopTestBase, fe_model_args
from env.rf.rf_stimulus import composite_codes


@pyuvm.test()
class TopBandWordsTest(TopTestBase):
    """Composite signals on every port; both bands' words against the model."""

    WATCHDOG_CYCLES = 3_000_000

    async def run_body(self):
        await self.check_identification()
        n = int(cocotb.plusargs.get("samples", 24000))
        decim0 = int(cocotb.plusargs.get("decim", 2))
        port0 = int(cocotb.plusargs.get("band0_port", 0))
        port1 = int(cocotb.plusargs.get("band1_port", 2))
        blank1 = int(cocotb.plusargs.get("band1_blank_thr", 0))
        fmt1 = int(cocotb.plusargs.get("band1_fmt", 0))
        bits = self.cfg["port_sample_bits"]
        plan = [(0, port0, fe_model_args(fmt=int(bits == 4), decim=decim0, shift=9))]
        if self.cfg["num_bands"] > 1:
            plan.append((1, port1, fe_model_args(fmt=fmt1, decim=4, shift=7, blank_thr=blank1,
                                                 blank_win=6 if blank1 else 0)))
        stimulus = {}
        for p in range(self.cfg["num_ports"]):
            code_bits = 4 if bits == 4 and (p == port0 or (fmt1 and p == port1)) else 2
            stimulus[p] = composite_codes(seed=100 + p, n_samples=n, bits=code_bits,
                                          port_bits=bits, n_sats=3 + p)
        tasks = []
        fed = {port for _, port, _ in plan}
        for p in range(self.cfg["num_ports"]):
            if p not in fed:
                tasks.append(cocotb.start_soon(self.play(p, *stimulus[p])))
        results = {}
        for band, port, fe in plan:
            results[band], task = await self.start_and_play(band, port, fe, *stimulus[port],
                                                            wait_done=False)
            tasks.append(task)
        for task in tasks:
            await task
        await self.drain()
        regs = self.env.regs
        for band, port, fe in plan:
            d = mp.DECIM_FACTORS[fe["decim"]]
            words = len(self.env.sb[band].expected)
            wr_idx = await regs.read48(rm.band_reg(band, rm.WR_IDX_LO))
            assert wr_idx == 8 * words, f"band {band}: WR_IDX {wr_idx}, model {8 * words}"
            status = await regs.read(rm.band_reg(band, rm.BAND_STATUS))
            assert status == rm.BAND_ST_RUNNING, f"band {band}: BAND_STATUS {status:#x}"
            assert await regs.read(rm.fe_reg(port, rm.DROP_COUNT)) == 0
            blanked = await regs.read(rm.fe_reg(port, rm.BLANK_COUNT))
            assert blanked == results[band].blank_count, \
                f"port {port}: BLANK_COUNT {blanked}, model {results[band].blank_count}"
            self.logger.info(f"band {band} from port {port}, D = {d}: {self.env.sb[band].matched} "
                             f"words equal to the model's, WR_IDX {wr_idx}")
