"""acg_loop: every coefficient term over the whole shift range, bit-exact against the model.

T16 (K1, K2, F2, G), T32 (K3, F3), T20 (D6, D7) and the plain scalings (W, Q) are exact for every
shift 0 .. 63 by the unit page: a left shift where the exponent 16, 32 or 20 minus the shift is
positive, an arithmetic right shift otherwise. One coefficient at a time is set in a set of its
own (the others 0 but W, which turns the commanded advance into words), with the mantissa scaled
so that the coefficient's value stays near 1 or below (a realistic range: G = 1 is 32768 x
2^-15); a channel on that set takes an initialization epoch and two measuring ones with a phase
and a frequency error and unequal early and late fingers, then a RESET. Every update and record
must equal the model's.
"""

import pyuvm

from acg_model import loop
from loop_test_base import LoopTestBase

SHIFTS = (0, 4, 8, 12, 14, 15, 16, 17, 20, 24, 31, 32, 33, 40, 47, 63)
TERMS = (loop.K1, loop.K2, loop.K3, loop.F2, loop.F3, loop.G, loop.W, loop.D6, loop.D7)


@pyuvm.test()
class LoopCoefShiftTest(LoopTestBase):

    async def run_phase(self):
        self.raise_objection()
        await self.reset()
        chan = self.rng.randrange(self.NC)
        s = self.rng.randrange(self.engine.loop_sets)
        await self.port.write_channel(chan, self.base_params(set_pull=s, set_track=s, set_long=s))
        await self.release()
        idx = 0
        for k in TERMS:
            for shift in SHIFTS:
                pairs = [(0, 0)] * loop.NUM_COEFS
                pairs[loop.W] = (32800, 11)
                mant = min(0xFFFF, max(1, (1 << shift) >> 1)) if shift < 17 else 0xC350
                pairs[k] = (mant, shift)
                if k == loop.G:
                    pairs[loop.K1] = (1, 17)
                await self.port.write_coefs({s: (pairs, loop.MODE_FLL_WIDE * (idx % 2))})
                await self.port.command(loop.cmd_word(loop.CMD_RESET, chan))
                for e in range(3):
                    ep = self.random_epoch(chan, e, code_rate=0x4000_0000,
                                           carr_rate=0x0100_0000 + 731 * e, bits=0,
                                           samples=4092)
                    ep["acc_i"][1], ep["acc_q"][1] = 30000 - 500 * e, 2000 + 3000 * e
                    ep["acc_i"][0], ep["acc_i"][2] = 3000 + e, 1000
                    await self.push(ep, {"status": loop.LOCK_PESS})
                await self.drain()
                idx += 1
        self.final()
        self.drop_objection()
