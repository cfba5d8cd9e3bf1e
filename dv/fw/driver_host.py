"""The acg_top tests' host sequences (the methods of env.top.top_host.TopHost that the
tracking and acquisition bases call) carried out by the C driver: finger profiles, channel
START, loop parameters and coefficient sets, lock parameters and global lock registers, the
epoch ring. The run generation of each channel is kept as TopHost keeps it."""

from __future__ import annotations

import ctypes as C

from fw import acg_lib as L
from fw.acg_fw import AcgFirmware

MASK32 = 0xFFFFFFFF


def signed(value: int, bits: int = 32) -> int:
    value = int(value) & ((1 << bits) - 1)
    return value - (1 << bits) if value >> (bits - 1) else value


def chan_cfg(cfg: dict) -> L.ChanCfg:
    sec = int(cfg["sec_code"])
    fields = {k: v for k, v in cfg.items() if k != "sec_code"}
    fields["sec_code"] = [(sec >> (32 * k)) & MASK32 for k in range(4)]
    return L.fill(L.ChanCfg, fields)


def loop_params(prm: dict) -> L.LoopParams:
    fields = dict(prm)
    for key, bits in (("ratio", 20), ("carr_aid", 32), ("code_aid", 32)):
        fields[key] = signed(prm.get(key, 0), bits)
    return L.fill(L.LoopParams, fields)


class DriverHost:
    """TopHost's interface on an AcgFirmware."""

    def __init__(self, fw: AcgFirmware):
        self.fw = fw
        self.gen = {}
        self.coefs: dict[int, dict[int, tuple[int, int]]] = {}

    async def write_profile(self, profile: int, fingers) -> None:
        for f, weights in enumerate(fingers):
            arr = (C.c_int * 16)(*[int(w) for w in weights])
            await self.fw.profile_write(profile, f, arr)

    async def start_channel(self, chan: int, cfg: dict, start: dict, shadow: dict) -> None:
        await self.fw.chan_start(chan, C.byref(chan_cfg(cfg)),
                                 C.byref(L.fill(L.ChanStart, start)),
                                 C.byref(L.fill(L.ChanShadow, shadow)))
        self.gen[chan] = (self.gen.get(chan, 0) + 1) % 16

    async def stop_channel(self, chan: int) -> None:
        await self.fw.chan_stop(chan)

    async def chan_state(self, chan: int) -> int:
        state = L.u32()
        await self.fw.chan_state(chan, C.byref(state))
        return state.value

    async def write_loop_params(self, chan: int, prm: dict, groups=None) -> None:
        mask = L_GROUPS_ALL if groups is None else sum(1 << g for g in groups)
        await self.fw.loop_write(chan, C.byref(loop_params(prm)), mask, 0, 0)

    async def write_coef(self, s: int, k: int, mant: int, shift: int) -> None:
        """Collected per set; the driver writes a set with its mode (write_set_mode)."""
        self.coefs.setdefault(s, {})[k] = (mant, shift)

    async def write_set_mode(self, s: int, mode: int) -> None:
        coefs = self.coefs.pop(s, {})
        arr = (L.Coef * 10)(*[L.Coef(*coefs.get(k, (0, 0))) for k in range(10)])
        await self.fw.loop_set_write(s, arr, mode)

    async def write_lock_params(self, chan: int, prm: dict) -> None:
        await self.fw.lock_write(chan, C.byref(L.fill(L.LockParams, prm)))

    async def write_lock_reg(self, off: int, word: int) -> None:
        await self.fw.lock_global(off, word)

    async def enable_epoch_ring(self, base: int, size_code: int, count: int = 0,
                                timeout: int = 0) -> None:
        await self.fw.ring_enable(0, base, size_code, count, timeout)


# Every WRITE group (control, profile, aiding, override) as the driver's mask.
L_GROUPS_ALL = 0xF


def acq_desc_struct(desc) -> L.AcqDesc:
    """The driver's acg_acq_desc_t of a model descriptor (acg_model.acq_desc.Descriptor)."""
    fields = {name: getattr(desc, name) for name, _ in L.AcqDesc._fields_ if name != "code"}
    fields["dopp_centre"] = signed(desc.dopp_centre)
    fields["dopp_step"] = signed(desc.dopp_step)
    out = L.fill(L.AcqDesc, fields)
    for g, code in enumerate(desc.codes):
        out.code[g] = L.fill(L.AcqCode, {n: getattr(code, n) for n, _ in L.AcqCode._fields_
                                         if hasattr(code, n)})
    return out
