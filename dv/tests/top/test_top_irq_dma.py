"""acg_top interrupts raised by the record path and the scheduler (registers page,
"Identification and interrupts" and "Results DMA rings", error stop; architecture page,
"Overrun and errors"), with a channel tracking a stream on port 0:

* DMA error (IRQ bit 3): the memory answers SLVERR to every write into the epoch ring; the
  first burst stops the ring: RING_STATUS = stopped on an AXI error, RING_ERR_ADDR = the ring
  base (the first beat of the first burst), RING_ERR_RESP = SLVERR with the logged bit,
  RING_WR = 0, the other rings untouched, IRQ bit 3 and irq_error_o set, no ring threshold;
* epoch-ring threshold (bit 8): with the error removed, the refusal and the interrupt cleared
  and the ring enabled again (coalescing count 1), records are written: RING_WR advances, never
  more than 2^size ahead of RING_RD, bit 8 and irq_ring_o set, following enable and W1C;
* channel overrun (bit 1): once the band has written more than the buffer holds, a channel
  started at sample 0 is overrun at its first read: ChanOverrun, bit 1, irq_error_o.

The sample stream is checked word for word against the front-end model by the environment's
band scoreboard; the record contents are the end-to-end tests' subject, not this one's.
"""

import pyuvm
from cocotb.triggers import Timer

from acg_model import loop as lm
from env.regs import dma_regmap as dr
from env.regs import regmap as rm
from env.regs import regs_chan as rc
from env.top.error_window import ErrorWindow
from env.regs.regs_bus import OKAY
from env.regs.regs_test_base import RegsTestBase
from env.rf.rf_stimulus import composite_codes
from env.top.top_test_base import fe_model_args

RING_BASE = 0x0010_0000
RING_SIZE = 4
CODE_LEN = 255
CODE_RATE = 0x4000_0000          # 0.25 chip per sample: 1,020 samples per epoch
CHAN_OVERRUN = 3
CHAN_RUNNING = 2
SBUF_GUARD = 256


@pyuvm.test()
class TopIrqDmaTest(RegsTestBase):
    """DMA error, ring threshold and channel overrun interrupts."""

    WATCHDOG_CYCLES = 40_000_000

    async def run_body(self):
        self.chan = rc.ChanHost(self.env.regs)
        regs = self.env.regs
        cfg = self.cfg
        self.ring_bytes = dr.slot_beats(dr.RING_EPOCH, cfg) * dr.BEAT_BYTES << RING_SIZE
        self.window = ErrorWindow(RING_BASE, self.ring_bytes)
        self.env.mem.add_error_window(self.window)
        await self.expect_write(rm.IRQ_ENABLE, rm.IRQ_DMA_ERROR | rm.IRQ_CHAN_OVERRUN, OKAY,
                                "IRQ_ENABLE")
        await self.enable_ring()
        # Loop parameters of the channels: loops off, the reset finger map.
        prm = lm.default_params()
        for off, word in lm.staging_words(prm).items():
            await regs.write(lm.LOOP_WINDOW + off, word)
        for chan in (0, 1):
            await regs.write(lm.LOOP_WINDOW + lm.REG_LOOP_CMD,
                             lm.cmd_word(lm.CMD_WRITE, chan, sorted(lm.GROUP_FIELDS)))
            # Done at most 52 cycles after the write (loop unit page, "Register window").
            await self.core_cycles(100)
        # Stream on port 0 into band 0: enough for the buffer to wrap past sample 0.
        held = 8 * cfg["sbuf_words"] + SBUF_GUARD
        n = held + 12 * 1024
        i_codes, q_codes = composite_codes(seed=self.rng.getrandbits(16), n_samples=n, bits=2,
                                           port_bits=cfg["port_sample_bits"])
        fe = fe_model_args(fmt=0, decim=0, shift=8)
        _, play = await self.start_and_play(0, 0, fe, i_codes, q_codes, wait_done=False)
        wr_idx = await regs.read48(rm.band_reg(0, rm.WR_IDX_LO))
        ccfg, start, shadow = rc.lfsr_channel(start_idx=(wr_idx + 2048) // 64 * 64)
        ccfg["code_len"] = CODE_LEN
        shadow["code_rate"] = CODE_RATE
        await self.chan.stage(ccfg, start, shadow)
        status = await self.chan.command(0, rm.CHAN_OP_START)
        assert status == rm.CMD_ST_DONE, f"START of channel 0: CHAN_CMD_STATUS {status:#x}"
        await self.check_dma_error()
        await self.check_threshold()
        await self.check_overrun(ccfg, shadow, held)
        await play
        await self.drain()

    async def enable_ring(self, count: int = 1):
        for off, value in ((dr.BASE_LO, RING_BASE), (dr.BASE_HI, 0), (dr.TIMEOUT, 0),
                           (dr.CTRL, dr.ctrl_value(RING_SIZE, count))):
            await self.expect_write(dr.reg(dr.RING_EPOCH, off), value, OKAY, f"ring {off:#x}")
        status = await self.expect_read(dr.reg(dr.RING_EPOCH, dr.STATUS), OKAY, "RING_STATUS")
        assert status == dr.STATUS_RUNNING, f"epoch ring RING_STATUS {status:#x} at the enable"

    async def ring_reg(self, off: int) -> int:
        return await self.expect_read(dr.reg(dr.RING_EPOCH, off), OKAY, f"ring {off:#x}")

    async def wait_raw(self, bit: int, what: str, limit_us: float = 2000.0) -> int:
        waited = 0.0
        while True:
            raw = await self.expect_read(rm.IRQ_RAW, OKAY, "IRQ_RAW")
            if raw & bit:
                return raw
            assert waited < limit_us, f"{what}: IRQ_RAW {raw:#x} after {waited:.0f} us"
            await Timer(5, "us")
            waited += 5

    async def check_dma_error(self):
        raw = await self.wait_raw(rm.IRQ_DMA_ERROR, "SLVERR on every ring write")
        await self.core_cycles(4)
        status = await self.ring_reg(dr.STATUS)
        assert status == dr.STATUS_ERR_STOP, f"RING_STATUS {status:#x} after the SLVERR, " \
            f"expected stopped on an AXI error only"
        err = await self.ring_reg(dr.ERR_ADDR_LO) | (await self.ring_reg(dr.ERR_ADDR_HI)) << 32
        assert err == RING_BASE, f"RING_ERR_ADDR {err:#x}, expected the ring base {RING_BASE:#x}"
        resp = await self.ring_reg(dr.ERR_RESP)
        assert resp == dr.ERR_RESP_VALID | dr.RESP_SLVERR, f"RING_ERR_RESP {resp:#x}"
        assert await self.ring_reg(dr.WR) == 0, "RING_WR moved although no burst succeeded"
        for ring in (dr.RING_MAP, dr.RING_SNAP):
            other = await self.expect_read(dr.reg(ring, dr.STATUS), OKAY, "RING_STATUS")
            assert other == 0, f"ring {ring} RING_STATUS {other:#x} after ring 0 failed"
        assert not raw & rm.IRQ_RING_EPOCH, f"IRQ_RAW {raw:#x}: threshold without a record"
        assert self.env.irq.level("irq_error") == 1, "irq_error_o low with bit 3 enabled"
        assert self.env.irq.level("irq_ring") == 0
        given = self.env.mem.errors_given
        assert given and given[0][0] == "write" and given[0][1] == RING_BASE, \
            f"first error given by the memory: {given[:1]}"
        self.report(f"DMA error: ring stopped, {len(given)} bursts answered SLVERR")
        # Clear: memory good again, status W1C, interrupt W1C.
        self.env.mem.windows.remove(self.window)
        await self.expect_write(dr.reg(dr.RING_EPOCH, dr.STATUS), dr.STATUS_ERR_STOP, OKAY,
                                "RING_STATUS W1C")
        assert await self.ring_reg(dr.STATUS) == 0
        await self.expect_write(rm.IRQ_STATUS, rm.IRQ_DMA_ERROR, OKAY, "IRQ_STATUS W1C")
        await self.core_cycles(4)
        assert self.env.irq.level("irq_error") == 0, "irq_error_o high after the W1C"
        # The log stays until the next error.
        assert await self.ring_reg(dr.ERR_RESP) == dr.ERR_RESP_VALID | dr.RESP_SLVERR

    async def check_threshold(self):
        await self.expect_write(rm.IRQ_ENABLE, rm.IRQ_RING_EPOCH | rm.IRQ_CHAN_OVERRUN, OKAY,
                                "IRQ_ENABLE")
        await self.enable_ring(count=1)
        raw = await self.wait_raw(rm.IRQ_RING_EPOCH, "records after the re-enable")
        assert not raw & rm.IRQ_DMA_ERROR, f"IRQ_RAW {raw:#x}: DMA error with a good memory"
        wr = await self.ring_reg(dr.WR)
        assert 1 <= wr <= 1 << RING_SIZE, f"RING_WR {wr} with RING_RD 0"
        await self.core_cycles(4)
        assert self.env.irq.level("irq_ring") == 1, "irq_ring_o low with bit 8 set and enabled"
        await self.expect_write(rm.IRQ_ENABLE, rm.IRQ_CHAN_OVERRUN, OKAY, "IRQ_ENABLE")
        await self.core_cycles(4)
        assert self.env.irq.level("irq_ring") == 0, "irq_ring_o high with bit 8 disabled"
        # Release every record written so far; more records and events follow.
        await self.expect_write(dr.reg(dr.RING_EPOCH, dr.RD), wr, OKAY, "RING_RD")
        await self.expect_write(rm.IRQ_STATUS, rm.IRQ_RING_EPOCH, OKAY, "IRQ_STATUS W1C")
        await self.wait_raw(rm.IRQ_RING_EPOCH, "records after RING_RD moved")
        wr2 = await self.ring_reg(dr.WR)
        assert wr < wr2 <= wr + (1 << RING_SIZE), f"RING_WR {wr2} after RING_RD = {wr}"
        await self.expect_write(dr.reg(dr.RING_EPOCH, dr.CTRL),
                                dr.ctrl_value(RING_SIZE, 1, enable=False), OKAY, "ring off")
        await self.expect_write(rm.IRQ_STATUS, rm.IRQ_RING_EPOCH, OKAY, "IRQ_STATUS W1C")
        self.report(f"ring threshold: RING_WR {wr} then {wr2}")

    async def check_overrun(self, ccfg: dict, shadow: dict, held: int):
        regs = self.env.regs
        while await regs.read48(rm.band_reg(0, rm.WR_IDX_LO)) < held + 4096:
            await Timer(10, "us")
        chan = 1
        await self.chan.stage(ccfg, dict(rc.START_ZERO), shadow)
        status = await self.chan.command(chan, rm.CHAN_OP_START)
        assert status == rm.CMD_ST_DONE, f"START at sample 0: CHAN_CMD_STATUS {status:#x}"
        raw = await self.wait_raw(rm.IRQ_CHAN_OVERRUN, "channel started behind the buffer")
        assert await self.chan.state(chan) == CHAN_OVERRUN, "channel 1 not in ChanOverrun"
        state0 = await self.chan.state(0)
        assert state0 == CHAN_RUNNING, f"channel 0 state {state0} while channel 1 overran"
        await self.core_cycles(4)
        assert self.env.irq.level("irq_error") == 1, "irq_error_o low with bit 1 enabled"
        await self.expect_write(rm.IRQ_STATUS, rm.IRQ_CHAN_OVERRUN, OKAY, "IRQ_STATUS W1C")
        for c in (0, 1):
            await self.chan.command(c, rm.CHAN_OP_STOP)
        self.report(f"overrun: IRQ_RAW {raw:#x}")

