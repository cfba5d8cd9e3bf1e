"""Channel commands of the register map (registers page, "Channel commands") for the register,
interrupt and Q-Channel tests: the staging words of chan_cfg_t, chan_start_t and chan_shadow_t
as the page lays them out, a legal LFSR channel and a legal memory-code channel from the
reference model's generator settings, and the command sequence with its status."""

from __future__ import annotations

import acg_model
from env.regs import regmap as rm


def stg_words(cfg: dict, start: dict, shadow: dict) -> list[tuple[int, int]]:
    """(address, word) of every staging register for these chan_cfg_t / chan_start_t /
    chan_shadow_t dicts."""
    c0 = (cfg["code_len"] & 0x3FFF | (cfg["lfsr_a_len"] & 0xF) << 14
          | (cfg["lfsr_b_len"] & 0xF) << 18 | (cfg["boc_en"] & 1) << 22
          | (cfg["loop_closed"] & 1) << 23 | (cfg["epoch_periods"] & 0xFF) << 24)
    c1 = cfg["lfsr_a_taps"] & 0x3FFF | (cfg["lfsr_a_init"] & 0x3FFF) << 14
    c2 = cfg["lfsr_b_taps"] & 0x3FFF | (cfg["lfsr_b_init"] & 0x3FFF) << 14
    c3 = (cfg["lfsr_a_short"] & 0x3FFF | (cfg["sec_len"] & 0xFF) << 14 | (cfg["band"] & 1) << 22
          | (cfg["code_src"] & 1) << 23 | (cfg["mcode_slot"] & 0x1F) << 24)
    sec = int(cfg["sec_code"])
    words = [(rm.stg_cfg(k), w) for k, w in enumerate([c0, c1, c2, c3])]
    words += [(rm.stg_cfg(4 + k), (sec >> (32 * k)) & 0xFFFFFFFF) for k in range(4)]
    idx = int(start["start_idx"])
    s = [idx & 0xFFFFFFFF, (idx >> 32) & 0xFFFF,
         start["code_chip"] & 0x3FFF | (start["sec_idx"] & 0x7F) << 14
         | (start["period_idx"] & 0xFF) << 21,
         start["code_frac"] & 0xFFFFFFFF, start["carr_phase"] & 0xFFFFFFFF]
    words += [(rm.stg_start(k), w) for k, w in enumerate(s)]
    h = [shadow["code_rate"] & 0xFFFFFFFF, shadow["carr_rate"] & 0xFFFFFFFF,
         shadow["profile"] & 7 | (shadow["tap_spacing"] & 3) << 4]
    words += [(rm.stg_shadow(k), w) for k, w in enumerate(h)]
    return words


START_ZERO = {"start_idx": 0, "code_chip": 0, "code_frac": 0, "sec_idx": 0, "period_idx": 0,
              "carr_phase": 0}
SHADOW_SLOW = {"code_rate": 0x1000_0000, "carr_rate": 0x0010_0000, "profile": 0,
               "tap_spacing": 0}


def lfsr_channel(start_idx: int = 0) -> tuple[dict, dict, dict]:
    """A legal GPS L1 C/A channel (PRN 1) on band 0, one code period per epoch."""
    cfg = acg_model.make_chan_cfg(acg_model.gps_ca_gen_cfg(1), band=0, epoch_periods=1)
    return cfg, dict(START_ZERO, start_idx=start_idx), dict(SHADOW_SLOW)


def mcode_channel(slot: int) -> tuple[dict, dict, dict]:
    """A memory-code channel on a slot: 1,023 chips, band 0, one period per epoch."""
    cfg = acg_model.make_chan_cfg(None, code_len=1023, code_src=1, mcode_slot=slot, band=0,
                                  epoch_periods=1)
    return cfg, dict(START_ZERO), dict(SHADOW_SLOW)


class ChanHost:
    """Channel commands on the register-bus agent (agents.axil)."""

    TIMEOUT_NS = 20_000

    def __init__(self, regs):
        self.regs = regs

    async def stage(self, cfg: dict, start: dict, shadow: dict) -> None:
        for addr, word in stg_words(cfg, start, shadow):
            await self.regs.write(addr, word)

    async def command(self, chan: int, op: int) -> int:
        """Write CHAN_CMD and wait until busy clears; returns CHAN_CMD_STATUS."""
        await self.regs.write(rm.CHAN_CMD, rm.chan_cmd(chan, op))
        return await self.regs.poll(rm.CHAN_CMD_STATUS, rm.CMD_ST_BUSY, 0,
                                    timeout_ns=self.TIMEOUT_NS, interval_ns=20)

    async def state(self, chan: int) -> int:
        word = await self.regs.read(rm.chan_state(chan // 8))
        return (word >> (4 * (chan % 8))) & 0xF
