"""acg_top port reset while its band runs, with a channel tracking the band and the port
streaming (front-end page, "Interfaces and assumptions": a port reset empties the FIFO and the
band stops sending words; architecture page, "Overrun and errors": when a band stops, every
channel of the band that has read its stream enters ChanOverrun with the overrun event).

The band must stop as it does on a FIFO overflow: BAND_STATUS loses its running bit within a
bounded time and WR_IDX no longer moves; the running channel of the band enters ChanOverrun and
IRQ_RAW bit 1 (channel overrun) is set, with irq_error_o high since the bit is enabled. Before
the reset the channel runs and bit 1 is clear. The words written before the reset are checked
word for word against the front-end model by the environment's band scoreboard.
"""

import pyuvm
from cocotb.triggers import Timer

from acg_model import loop as lm
from env.regs import dma_regmap as dr
from env.regs import regmap as rm
from env.regs import regs_chan as rc
from env.regs.regs_bus import OKAY
from env.regs.regs_test_base import RegsTestBase
from env.rf.rf_stimulus import composite_codes
from env.top.top_test_base import fe_model_args

RING_BASE = 0x0010_0000
RING_SIZE = 4
CODE_LEN = 255
CODE_RATE = 0x4000_0000          # 0.25 chip per sample: 1,020 samples per epoch
CHAN_RUNNING = 2
CHAN_OVERRUN = 3
# The pages give no latency for the stop: allow 50 us (over 20,000 core cycles).
STOP_LIMIT_US = 50


@pyuvm.test()
class TopPortResetTest(RegsTestBase):
    """Port 0 reset while band 0 runs from it and channel 0 tracks band 0."""

    WATCHDOG_CYCLES = 20_000_000

    async def run_body(self):
        self.chan = rc.ChanHost(self.env.regs)
        regs = self.env.regs
        cfg = self.cfg
        await self.expect_write(rm.IRQ_ENABLE, rm.IRQ_CHAN_OVERRUN, OKAY, "IRQ_ENABLE")
        for off, value in ((dr.BASE_LO, RING_BASE), (dr.BASE_HI, 0), (dr.TIMEOUT, 0),
                           (dr.CTRL, dr.ctrl_value(RING_SIZE, 1))):
            await self.expect_write(dr.reg(dr.RING_EPOCH, off), value, OKAY, f"ring {off:#x}")
        prm = lm.default_params()
        for off, word in lm.staging_words(prm).items():
            await regs.write(lm.LOOP_WINDOW + off, word)
        await regs.write(lm.LOOP_WINDOW + lm.REG_LOOP_CMD,
                         lm.cmd_word(lm.CMD_WRITE, 0, sorted(lm.GROUP_FIELDS)))
        await self.core_cycles(100)
        n = 40000
        i_codes, q_codes = composite_codes(seed=self.rng.getrandbits(16), n_samples=n, bits=2,
                                           port_bits=cfg["port_sample_bits"])
        fe = fe_model_args(fmt=0, decim=0, shift=8)
        _, play = await self.start_and_play(0, 0, fe, i_codes, q_codes, wait_done=False,
                                            min_words=1)
        wr_idx = await regs.read48(rm.band_reg(0, rm.WR_IDX_LO))
        ccfg, start, shadow = rc.lfsr_channel(start_idx=(wr_idx + 2048) // 64 * 64)
        ccfg["code_len"] = CODE_LEN
        shadow["code_rate"] = CODE_RATE
        await self.chan.stage(ccfg, start, shadow)
        status = await self.chan.command(0, rm.CHAN_OP_START)
        assert status == rm.CMD_ST_DONE, f"START of channel 0: CHAN_CMD_STATUS {status:#x}"
        for _ in range(100):
            state = await self.chan.state(0)
            if state == CHAN_RUNNING:
                break
            await Timer(2, "us")
        assert state == CHAN_RUNNING, f"channel 0 state {state}, not running before the reset"
        await Timer(self.rng.randrange(2000, 12000), "ns")
        raw = await self.expect_read(rm.IRQ_RAW, OKAY, "IRQ_RAW")
        assert not raw & rm.IRQ_CHAN_OVERRUN, f"IRQ_RAW {raw:#x} before the port reset"
        assert await self.band_status() & rm.BAND_ST_RUNNING, "band 0 not running before"
        # Port 0 alone is reset, at a random instant, while it streams.
        rf_ps = self.tb_cfg.rf_ps[0]
        await Timer(self.rng.randrange(1, rf_ps), "ps")
        mask = (1 << cfg["num_ports"]) - 1
        self.dut.rf_rst_ni.value = mask & ~1
        await Timer(16 * rf_ps, "ps")
        self.dut.rf_rst_ni.value = mask
        self.env.rf[0].driver.reset_count()
        waited = 0
        while True:
            band = await self.band_status()
            raw = await self.expect_read(rm.IRQ_RAW, OKAY, "IRQ_RAW")
            state = await self.chan.state(0)
            done = not band & rm.BAND_ST_RUNNING and raw & rm.IRQ_CHAN_OVERRUN and \
                state == CHAN_OVERRUN
            if done or waited >= STOP_LIMIT_US:
                break
            await Timer(2, "us")
            waited += 2
        wr1 = await regs.read48(rm.band_reg(0, rm.WR_IDX_LO))
        await Timer(10, "us")
        wr2 = await regs.read48(rm.band_reg(0, rm.WR_IDX_LO))
        self.report(f"port reset: BAND_STATUS {band:#x}, IRQ_RAW {raw:#x}, channel 0 state "
                    f"{state}, WR_IDX {wr1} then {wr2}, {waited} us after the release")
        assert not band & rm.BAND_ST_RUNNING, \
            f"BAND_STATUS {band:#x}: band 0 still running {waited} us after its port's reset"
        assert wr1 == wr2, f"WR_IDX moved from {wr1} to {wr2} after the band stopped"
        assert raw & rm.IRQ_CHAN_OVERRUN, f"IRQ_RAW {raw:#x}: no channel overrun event"
        assert state == CHAN_OVERRUN, f"channel 0 state {state}, expected ChanOverrun"
        await self.core_cycles(4)
        assert self.env.irq.level("irq_error") == 1, "irq_error_o low with bit 1 enabled"
        await play
        await self.drain()

    async def band_status(self) -> int:
        return await self.expect_read(rm.band_reg(0, rm.BAND_STATUS), OKAY, "BAND_STATUS")
