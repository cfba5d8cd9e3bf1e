"""Host-side register sequences of the acg_top tests, typed from the register map
(registers page: channel commands, finger profiles; interfaces page: ring registers; the
tracking-loop unit page: the loop window; the lock unit page: the lock window): finger
profiles, channel START / STOP / SHADOW through the staging registers, loop parameters,
coefficients and set modes, lock parameters and global lock registers, and the epoch-ring
set-up. Every access goes through the AXI4-Lite register agent with its response checked."""

from __future__ import annotations

import acg_model
from acg_model import lock as lkm
from acg_model import loop as lm
from env.regs import regmap as rm


def stg_cfg_words(cfg: dict) -> list[int]:
    """STG_CFG0..7 of a chan_cfg_t dict."""
    w0 = (cfg["code_len"] & 0x3FFF | (cfg["lfsr_a_len"] & 0xF) << 14
          | (cfg["lfsr_b_len"] & 0xF) << 18 | (cfg["boc_en"] & 1) << 22
          | (cfg["loop_closed"] & 1) << 23 | (cfg["epoch_periods"] & 0xFF) << 24)
    w1 = cfg["lfsr_a_taps"] & 0x3FFF | (cfg["lfsr_a_init"] & 0x3FFF) << 14
    w2 = cfg["lfsr_b_taps"] & 0x3FFF | (cfg["lfsr_b_init"] & 0x3FFF) << 14
    w3 = (cfg["lfsr_a_short"] & 0x3FFF | (cfg["sec_len"] & 0xFF) << 14 | (cfg["band"] & 1) << 22
          | (cfg["code_src"] & 1) << 23 | (cfg["mcode_slot"] & 0x1F) << 24)
    sec = int(cfg["sec_code"])
    return [w0, w1, w2, w3] + [(sec >> (32 * k)) & 0xFFFFFFFF for k in range(4)]


def stg_start_words(start: dict) -> list[int]:
    idx = int(start["start_idx"])
    return [idx & 0xFFFFFFFF, (idx >> 32) & 0xFFFF,
            start["code_chip"] & 0x3FFF | (start["sec_idx"] & 0x7F) << 14
            | (start["period_idx"] & 0xFF) << 21,
            start["code_frac"] & 0xFFFFFFFF, start["carr_phase"] & 0xFFFFFFFF]


def stg_shadow_words(shadow: dict) -> list[int]:
    return [shadow["code_rate"] & 0xFFFFFFFF, shadow["carr_rate"] & 0xFFFFFFFF,
            shadow.get("profile", 0) & 7 | (shadow.get("tap_spacing", 0) & 3) << 4]


class TopHost:
    """Register sequences on the register-bus agent (agents.axil)."""

    CMD_TIMEOUT_NS = 20_000

    def __init__(self, regs):
        self.regs = regs
        # Run generation of each channel as the specification gives it: 0 after reset, +1
        # (mod 16) at every START taken (start_channel's STARTs are legal and never refused).
        self.gen = {}

    # ---- Finger profiles -----------------------------------------------------------------
    async def write_profile(self, profile: int, fingers) -> None:
        """fingers: one list of 16 weights per finger."""
        for f, weights in enumerate(fingers):
            lo, hi = acg_model.profile_regs(weights)
            await self.regs.write(rm.profile_lo(profile, f), lo)
            await self.regs.write(rm.profile_hi(profile, f), hi)

    # ---- Channel commands ------------------------------------------------------------------
    async def command(self, chan: int, op: int, expect_refused: bool = False) -> int:
        await self.regs.write(rm.CHAN_CMD, rm.chan_cmd(chan, op))
        status = await self.regs.poll(rm.CHAN_CMD_STATUS, rm.CMD_ST_BUSY, 0,
                                      timeout_ns=self.CMD_TIMEOUT_NS, interval_ns=20)
        refused = bool(status & rm.CMD_ST_REFUSED)
        assert refused == expect_refused, f"channel {chan} operation {op}: CHAN_CMD_STATUS " \
            f"{status:#x}"
        return status

    async def write_staging(self, cfg: dict, start: dict, shadow: dict) -> None:
        """STG_CFG, STG_START and STG_SHADOW for the next START."""
        for k, w in enumerate(stg_cfg_words(cfg)):
            await self.regs.write(rm.stg_cfg(k), w)
        for k, w in enumerate(stg_start_words(start)):
            await self.regs.write(rm.stg_start(k), w)
        for k, w in enumerate(stg_shadow_words(shadow)):
            await self.regs.write(rm.stg_shadow(k), w)

    async def start_channel(self, chan: int, cfg: dict, start: dict, shadow: dict) -> None:
        await self.write_staging(cfg, start, shadow)
        await self.command(chan, rm.CHAN_OP_START)
        self.gen[chan] = (self.gen.get(chan, 0) + 1) % 16

    async def stop_channel(self, chan: int) -> None:
        await self.command(chan, rm.CHAN_OP_STOP)

    async def chan_state(self, chan: int) -> int:
        word = await self.regs.read(rm.chan_state(chan // 8))
        return (word >> (4 * (chan % 8))) & 0xF

    # ---- Tracking-loop window --------------------------------------------------------------
    async def loop_command(self, word: int) -> int:
        await self.regs.write(lm.LOOP_WINDOW + lm.REG_LOOP_CMD, word)
        status = await self.regs.poll(lm.LOOP_WINDOW + lm.REG_LOOP_CMD_STATUS, lm.STATUS_BUSY,
                                      0, timeout_ns=self.CMD_TIMEOUT_NS, interval_ns=20)
        assert not status & lm.STATUS_REFUSED, f"LOOP_CMD {word:#x} refused"
        return status

    async def write_loop_params(self, chan: int, prm: dict, groups=None) -> None:
        """WRITE command of the loop window with every group (or the ones given)."""
        groups = sorted(lm.GROUP_FIELDS) if groups is None else list(groups)
        for off, word in lm.staging_words(prm).items():
            await self.regs.write(lm.LOOP_WINDOW + off, word)
        await self.loop_command(lm.cmd_word(lm.CMD_WRITE, chan, groups))

    async def write_coef(self, s: int, k: int, mant: int, shift: int) -> None:
        await self.regs.write(lm.LOOP_WINDOW + lm.coef_reg(s, k), lm.pack_coef(mant, shift))

    async def write_set_mode(self, s: int, mode: int) -> None:
        await self.regs.write(lm.LOOP_WINDOW + lm.mode_reg(s), mode)

    # ---- Lock window -----------------------------------------------------------------------
    async def lock_command(self, word: int) -> int:
        await self.regs.write(lkm.LOCK_WINDOW + lkm.REG_LOCK_CMD, word)
        status = await self.regs.poll(lkm.LOCK_WINDOW + lkm.REG_LOCK_CMD_STATUS,
                                      lkm.STATUS_BUSY, 0, timeout_ns=self.CMD_TIMEOUT_NS,
                                      interval_ns=20)
        assert status == lkm.STATUS_DONE, f"LOCK_CMD {word:#x}: LOCK_CMD_STATUS {status:#x}"
        return status

    async def write_lock_params(self, chan: int, prm: dict) -> None:
        """WRITE command of the lock window: every staging register, then LOCK_CMD."""
        for off, word in lkm.encode_staging(prm).items():
            await self.regs.write(lkm.LOCK_WINDOW + off, word)
        await self.lock_command((chan & 0xFF) | lkm.CMD_WRITE << 8)

    async def write_lock_reg(self, off: int, word: int) -> None:
        """A register of the lock window (offset from 0x0B000)."""
        await self.regs.write(lkm.LOCK_WINDOW + off, word)

    async def read_lock_reg(self, off: int) -> int:
        return await self.regs.read(lkm.LOCK_WINDOW + off)

    # ---- Epoch ring ------------------------------------------------------------------------
    async def enable_epoch_ring(self, base: int, size_code: int, count: int = 0,
                                timeout: int = 0) -> None:
        r = rm.RING_EPOCH
        await self.regs.write(rm.reg(r, rm.BASE_LO), base & 0xFFFFFFFF)
        await self.regs.write(rm.reg(r, rm.BASE_HI), base >> 32)
        await self.regs.write(rm.reg(r, rm.TIMEOUT), timeout)
        await self.regs.write(rm.reg(r, rm.CTRL), rm.ctrl_value(size_code, count))
        status = await self.regs.read(rm.reg(r, rm.STATUS))
        assert status & rm.STATUS_RUNNING, f"epoch ring not running (RING_STATUS {status:#x})"
