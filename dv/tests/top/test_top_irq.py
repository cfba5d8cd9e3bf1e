"""acg_top interrupts (registers page, "Identification and interrupts"; integration page,
"Interrupts"), with the events the host and the pins can cause:

* band configuration refused (IRQ bit 4): an unsupported decimation code, a histogram window
  code above 12, a source port beyond num_ports or the 4-bit format on a 2-bit port (where the
  configuration has them), a port already feeding the other band (handset); BAND_STATUS shows
  the refusal (W1C) and the band that runs is untouched;
* channel configuration error (bit 2): START with an illegal configuration (code_len 0,
  epoch_periods 0, a memory-code slot not loaded since reset) puts the channel in
  ChanCfgError; after an MCODE_DATA write to the slot the same START is legal;
* front-end error (bit 0): the core clock held while a band streams, so that the port's FIFO
  overflows: FE_STATUS.fifo_overflow, BAND_STATUS.stopped-by-overflow and DROP_COUNT;

and for each: IRQ_RAW holds the event whatever IRQ_ENABLE says, IRQ_STATUS = IRQ_RAW &
IRQ_ENABLE, irq_error_o is the OR of the enabled bits [7:0] and follows enable and clear,
a W1C of one bit leaves the others, and irq_ring_o, irq_job_done_o and irq_lock_o, whose events
the host cannot cause here, stay low with their bits enabled. IRQ_ENABLE keeps only the
documented bits.
"""

import pyuvm
from cocotb.triggers import Timer

from env.regs import regmap as rm
from env.regs import regs_chan as rc
from env.regs import regs_spec as rs
from env.regs.regs_bus import OKAY, SLVERR
from env.regs.regs_test_base import RegsTestBase
from env.rf.rf_stimulus import composite_codes
from env.top.top_test_base import fe_model_args

UNSUPPORTED_DECIM = 7
CHAN_CFG_ERROR = 4
CHAN_STARTING = 1
CHAN_IDLE = 0
# Core cycles between an answered register write and the interrupt pins it must have changed
# (the output register follows the status by one cycle; the answer itself needs longer).
IRQ_SETTLE_CYCLES = 4


@pyuvm.test()
class TopIrqTest(RegsTestBase):
    """Interrupt status, enable, raw, clear and output mapping."""

    WATCHDOG_CYCLES = 6_000_000

    async def run_body(self):
        self.chan = rc.ChanHost(self.env.regs)
        await self.check_enable_bits()
        await self.check_band_refused()
        await self.check_chan_cfg_error()
        await self.check_two_sources()
        await self.check_fe_error()
        await self.check_other_outputs()

    # ---- Helpers -------------------------------------------------------------------------------
    async def irq_regs(self) -> tuple[int, int]:
        raw = await self.expect_read(rm.IRQ_RAW, OKAY, "IRQ_RAW")
        status = await self.expect_read(rm.IRQ_STATUS, OKAY, "IRQ_STATUS")
        return raw, status

    async def expect_irq(self, raw: int, enable: int, what: str) -> None:
        await self.core_cycles(IRQ_SETTLE_CYCLES)
        got_raw, got_status = await self.irq_regs()
        assert got_raw == raw, f"{what}: IRQ_RAW {got_raw:#x}, expected {raw:#x}"
        assert got_status == raw & enable, f"{what}: IRQ_STATUS {got_status:#x}, expected " \
            f"{raw & enable:#x} (IRQ_RAW {raw:#x} & IRQ_ENABLE {enable:#x})"
        pins = {"irq_error": int(bool(raw & enable & rm.IRQ_ERROR_MASK)),
                "irq_ring": int(bool(raw & enable & rm.IRQ_RING_MASK)),
                "irq_job_done": int(bool(raw & enable & rm.IRQ_JOB_DONE)),
                "irq_lock": int(bool(raw & enable & rm.IRQ_LOCK))}
        for name, level in pins.items():
            got = self.env.irq.level(name)
            assert got == level, f"{what}: {name}_o = {got}, expected {level} (IRQ_STATUS " \
                f"{raw & enable:#x})"

    async def set_enable(self, value: int) -> None:
        await self.expect_write(rm.IRQ_ENABLE, value, OKAY, "IRQ_ENABLE")

    async def clear(self, bits: int) -> None:
        await self.expect_write(rm.IRQ_STATUS, bits, OKAY, f"IRQ_STATUS W1C {bits:#x}")

    async def band_status(self, band: int) -> int:
        return await self.expect_read(rm.band_reg(band, rm.BAND_STATUS), OKAY, "BAND_STATUS")

    # ---- IRQ_ENABLE ------------------------------------------------------------------------
    async def check_enable_bits(self):
        await self.expect_irq(0, 0, "after reset")
        await self.set_enable(rs.MASK32)
        got = await self.expect_read(rm.IRQ_ENABLE, OKAY, "IRQ_ENABLE")
        assert got == rs.IRQ_BITS, f"IRQ_ENABLE {got:#x} after writing ones, expected " \
            f"{rs.IRQ_BITS:#x} (only the documented bits)"
        await self.expect_irq(0, rs.IRQ_BITS, "every bit enabled, no event")
        await self.expect_write(rm.IRQ_RAW, rs.MASK32, SLVERR, "write to RO IRQ_RAW")
        await self.expect_irq(0, rs.IRQ_BITS, "after a write to IRQ_RAW")
        await self.set_enable(0)

    # ---- Band configuration refused ------------------------------------------------------------
    async def refuse_band(self, band: int, port: int, fe_cfg: int, what: str, enable: int,
                          raw: int) -> int:
        """Program the port, enable the band: refused. Returns the new IRQ_RAW."""
        if port < self.cfg["num_ports"]:
            await self.expect_write(rm.fe_reg(port, rm.FE_CFG), fe_cfg, OKAY, "FE_CFG")
        await self.expect_write(rm.band_reg(band, rm.BAND_CTRL), rm.band_ctrl(True, port), OKAY,
                                f"BAND_CTRL ({what})")
        await self.core_cycles(16)
        status = await self.band_status(band)
        assert status == rm.BAND_ST_REFUSED, f"band {band} {what}: BAND_STATUS {status:#x}, " \
            f"expected refused only"
        raw |= rm.IRQ_BAND_REFUSED
        await self.expect_irq(raw, enable, f"band {band} refused ({what})")
        # The enable is written back to 0; the refusal bit clears by W1C.
        await self.expect_write(rm.band_reg(band, rm.BAND_CTRL), rm.band_ctrl(False, port), OKAY,
                                "BAND_CTRL off")
        await self.expect_write(rm.band_reg(band, rm.BAND_STATUS), rm.BAND_ST_REFUSED, OKAY,
                                "BAND_STATUS W1C")
        assert await self.band_status(band) == 0, f"band {band}: refusal not cleared"
        return raw

    async def check_band_refused(self):
        cfg = self.cfg
        bad_decim = rm.fe_cfg(decim=UNSUPPORTED_DECIM)
        bad_hist = rm.fe_cfg(hist_win=13)
        # Enable off: the event reaches IRQ_RAW only.
        raw = await self.refuse_band(0, 0, bad_decim, "decimation code 7", 0, 0)
        # Enable on: IRQ_STATUS and irq_error_o follow; a new event with the bit still set.
        await self.set_enable(rm.IRQ_BAND_REFUSED)
        await self.expect_irq(raw, rm.IRQ_BAND_REFUSED, "bit 4 enabled")
        raw = await self.refuse_band(0, 0, bad_hist, "histogram window 13", rm.IRQ_BAND_REFUSED,
                                     raw)
        # Disable masks the pin and the status, not the raw bit; a W1C while disabled clears
        # the latched bit (register-file unit page: the W1C clears IRQ_RAW).
        await self.set_enable(0)
        await self.expect_irq(raw, 0, "bit 4 disabled")
        await self.clear(rm.IRQ_BAND_REFUSED)
        await self.expect_irq(0, 0, "W1C of bit 4 while disabled")
        raw = await self.refuse_band(0, 0, bad_decim, "decimation code 7 again", 0, 0)
        await self.set_enable(0)
        await self.expect_irq(raw, 0, "bit 4 disabled again")
        await self.set_enable(rm.IRQ_BAND_REFUSED)
        await self.expect_irq(raw, rm.IRQ_BAND_REFUSED, "bit 4 re-enabled")
        # W1C of another bit leaves it; W1C of bit 4 clears it and the pin.
        await self.clear(rs.IRQ_BITS & ~rm.IRQ_BAND_REFUSED)
        await self.expect_irq(raw, rm.IRQ_BAND_REFUSED, "W1C of the other bits")
        await self.clear(rm.IRQ_BAND_REFUSED)
        raw = 0
        await self.expect_irq(raw, rm.IRQ_BAND_REFUSED, "W1C of bit 4")
        if cfg["num_ports"] < 4:
            raw = await self.refuse_band(0, cfg["num_ports"], 0, "port beyond num_ports",
                                         rm.IRQ_BAND_REFUSED, raw)
        if cfg["port_sample_bits"] == 2:
            raw = await self.refuse_band(0, 0, rm.fe_cfg(fmt=1), "4-bit format on a 2-bit port",
                                         rm.IRQ_BAND_REFUSED, raw)
        if cfg["num_bands"] > 1:
            # A port already feeding the other band: band 0 runs on port 1, band 1 asks for it.
            await self.expect_write(rm.fe_reg(1, rm.FE_CFG), rm.FE_CFG_RESET, OKAY, "FE_CFG")
            await self.expect_write(rm.band_reg(0, rm.BAND_CTRL), rm.band_ctrl(True, 1), OKAY,
                                    "band 0 on port 1")
            await self.env.regs.poll(rm.band_reg(0, rm.BAND_STATUS), rm.BAND_ST_RUNNING,
                                     rm.BAND_ST_RUNNING, 5000)
            raw = await self.refuse_band(1, 1, rm.FE_CFG_RESET, "port 1 already feeds band 0",
                                         rm.IRQ_BAND_REFUSED, raw)
            status = await self.band_status(0)
            assert status == rm.BAND_ST_RUNNING, f"band 0 BAND_STATUS {status:#x} after band " \
                f"1 was refused its port"
            await self.expect_write(rm.band_reg(0, rm.BAND_CTRL), rm.band_ctrl(False, 1), OKAY,
                                    "band 0 off")
            await self.env.regs.poll(rm.band_reg(0, rm.BAND_STATUS), rm.BAND_ST_RUNNING, 0, 5000)
        await self.clear(rm.IRQ_BAND_REFUSED)
        await self.set_enable(0)
        await self.expect_irq(0, 0, "band refusals cleared")
        await self.expect_write(rm.fe_reg(0, rm.FE_CFG), rm.FE_CFG_RESET, OKAY, "FE_CFG")

    # ---- Channel configuration error -----------------------------------------------------------
    async def start_cfg_error(self, chan: int, cfg: dict, start: dict, shadow: dict,
                              what: str) -> None:
        await self.chan.stage(cfg, start, shadow)
        status = await self.chan.command(chan, rm.CHAN_OP_START)
        assert status == rm.CMD_ST_DONE, f"START of channel {chan} ({what}): CHAN_CMD_STATUS " \
            f"{status:#x}, expected done (a refused configuration is answered as done)"
        state = await self.chan.state(chan)
        assert state == CHAN_CFG_ERROR, f"channel {chan} ({what}): state {state}, expected " \
            f"ChanCfgError"

    async def check_chan_cfg_error(self):
        nch = self.cfg["num_channels"]
        enable = rm.IRQ_CHAN_CFG_ERROR
        await self.set_enable(enable)
        cfg, start, shadow = rc.lfsr_channel()
        zero = {k: 0 for k in cfg}
        zero["sec_code"] = 0
        await self.start_cfg_error(0, zero, rc.START_ZERO, dict(shadow), "all-zero staging")
        await self.expect_irq(rm.IRQ_CHAN_CFG_ERROR, enable, "START with code_len 0")
        await self.clear(rm.IRQ_CHAN_CFG_ERROR)
        await self.expect_irq(0, enable, "bit 2 cleared")
        await self.start_cfg_error(nch - 1, dict(cfg, epoch_periods=0), start, shadow,
                                   "epoch_periods 0")
        await self.expect_irq(rm.IRQ_CHAN_CFG_ERROR, enable, "START with epoch_periods 0")
        await self.clear(rm.IRQ_CHAN_CFG_ERROR)
        # A memory-code slot never loaded: refused; once MCODE_DATA wrote it, START is legal.
        slot = self.cfg["mcode_slots"] - 1
        mcfg, mstart, mshadow = rc.mcode_channel(slot)
        chan = 1 % nch
        await self.start_cfg_error(chan, mcfg, mstart, mshadow, f"memory-code slot {slot} unloaded")
        await self.expect_irq(rm.IRQ_CHAN_CFG_ERROR, enable, "START on an unloaded slot")
        await self.clear(rm.IRQ_CHAN_CFG_ERROR)
        await self.expect_write(rm.MCODE_ADDR, slot << 8, OKAY, "MCODE_ADDR")
        for _ in range(32):
            await self.expect_write(rm.MCODE_DATA, self.rng.getrandbits(32), OKAY, "MCODE_DATA")
        await self.chan.stage(mcfg, mstart, mshadow)
        status = await self.chan.command(chan, rm.CHAN_OP_START)
        assert status == rm.CMD_ST_DONE, f"START on loaded slot {slot}: status {status:#x}"
        state = await self.chan.state(chan)
        assert state == CHAN_STARTING, f"channel {chan} on loaded slot {slot}: state {state}, " \
            f"expected ChanStarting (its band is not running)"
        await self.expect_irq(0, enable, "legal START")
        # START on a channel that is not idle is refused; STOP makes it idle.
        status = await self.chan.command(chan, rm.CHAN_OP_START)
        assert status == rm.CMD_ST_REFUSED, f"START of a starting channel: status {status:#x}"
        status = await self.chan.command(chan, rm.CHAN_OP_STOP)
        assert status == rm.CMD_ST_DONE, f"STOP: status {status:#x}"
        assert await self.chan.state(chan) == CHAN_IDLE
        await self.expect_irq(0, enable, "after the refused START and the STOP")
        # Leave channel 0 and the last channel in ChanCfgError: a later START clears it.
        await self.set_enable(0)

    # ---- Two sources on one pin ----------------------------------------------------------------
    async def check_two_sources(self):
        enable = rm.IRQ_CHAN_CFG_ERROR | rm.IRQ_BAND_REFUSED
        await self.set_enable(enable)
        cfg, start, shadow = rc.lfsr_channel()
        await self.start_cfg_error(0, dict(cfg, code_len=0), start, shadow, "code_len 0")
        raw = await self.refuse_band(0, 0, rm.fe_cfg(decim=UNSUPPORTED_DECIM), "decimation 7",
                                     enable, rm.IRQ_CHAN_CFG_ERROR)
        assert raw == enable
        await self.clear(rm.IRQ_CHAN_CFG_ERROR)
        await self.expect_irq(rm.IRQ_BAND_REFUSED, enable, "one of two sources cleared")
        await self.clear(rm.IRQ_BAND_REFUSED)
        await self.expect_irq(0, enable, "both cleared")
        await self.set_enable(0)
        await self.expect_write(rm.fe_reg(0, rm.FE_CFG), rm.FE_CFG_RESET, OKAY, "FE_CFG")

    # ---- Front-end error: FIFO overflow while the core clock is held -------------------------
    async def check_fe_error(self):
        port, band = 0, 0
        enable = rm.IRQ_FE_ERROR
        await self.set_enable(enable)
        fe = fe_model_args(fmt=0, decim=0, shift=8)
        i_codes, q_codes = composite_codes(seed=self.rng.getrandbits(16), n_samples=6000, bits=2,
                                           port_bits=self.cfg["port_sample_bits"])
        # The words written before the overflow must be the model's from the band start (a
        # prefix of the block: the band stops at the overflow, so no shifted word follows).
        _, play = await self.start_and_play(band, port, fe, i_codes, q_codes, wait_done=False,
                                            min_words=1)
        await Timer(400 * self.tb_cfg.rf_ps[port], "ps")
        assert await self.expect_read(rm.fe_reg(port, rm.DROP_COUNT), OKAY, "DROP_COUNT") == 0
        # Hold the core clock for 1,000 sample periods: far more than 16 words of FIFO.
        words_before = self.env.sb[band].received
        self.dut.core_hold_i.value = 1
        await Timer(1000 * self.tb_cfg.rf_ps[port], "ps")
        words_held = self.env.sb[band].received - words_before
        self.dut.core_hold_i.value = 0
        # The page gives no latency for the status: allow 1,000 sample periods.
        limit = 1000 * self.tb_cfg.rf_ps[port] // 1000
        waited = 0
        while True:
            fe_status = await self.expect_read(rm.fe_reg(port, rm.FE_STATUS), OKAY, "FE_STATUS")
            if fe_status & rm.FE_ST_FIFO_OVERFLOW or waited >= limit:
                break
            await Timer(200, "ns")
            waited += 200
        self.report(f"FIFO overflow: FE_STATUS {fe_status:#x} about {waited} ns after the "
                    f"core clock came back")
        status = await self.band_status(band)
        drops = await self.expect_read(rm.fe_reg(port, rm.DROP_COUNT), OKAY, "DROP_COUNT")
        assert fe_status & rm.FE_ST_FIFO_OVERFLOW, f"FE_STATUS {fe_status:#x}: no overflow " \
            f"(BAND_STATUS {status:#x}, DROP_COUNT {drops}, {words_held} band words written " \
            f"while the core clock was held, {self.env.sb[band].received} in all)"
        assert status == rm.BAND_ST_OVERFLOW_STOP, f"BAND_STATUS {status:#x}, expected " \
            f"stopped by FIFO overflow only"
        assert drops > 0, "DROP_COUNT 0 after an overflow"
        await self.expect_irq(rm.IRQ_FE_ERROR, enable, "FIFO overflow")
        await play
        # Clearing the port's sticky status does not clear the interrupt, W1C does.
        await self.expect_write(rm.fe_reg(port, rm.FE_STATUS), rm.FE_ST_FIFO_OVERFLOW, OKAY,
                                "FE_STATUS W1C")
        fe_status = await self.expect_read(rm.fe_reg(port, rm.FE_STATUS), OKAY, "FE_STATUS")
        assert not fe_status & rm.FE_ST_FIFO_OVERFLOW, f"FE_STATUS {fe_status:#x} after W1C"
        await self.expect_irq(rm.IRQ_FE_ERROR, enable, "FE_STATUS cleared, IRQ not")
        await self.clear(rm.IRQ_FE_ERROR)
        await self.expect_irq(0, enable, "bit 0 cleared")
        await self.expect_write(rm.band_reg(band, rm.BAND_CTRL), rm.band_ctrl(False, port), OKAY,
                                "BAND_CTRL off")
        await self.expect_write(rm.band_reg(band, rm.BAND_STATUS), rm.BAND_ST_OVERFLOW_STOP, OKAY,
                                "BAND_STATUS W1C")
        assert await self.band_status(band) == 0
        await self.set_enable(0)

    async def check_other_outputs(self):
        for name in ("irq_ring", "irq_job_done", "irq_lock"):
            assert self.env.irq.rises(name) == 0, f"{name}_o rose with no event of its bits"
        rises = self.env.irq.rises("irq_error")
        assert rises >= 6, f"irq_error_o rose {rises} times"
        self.report(f"irq_error_o rose {rises} times; the other outputs stayed low")
