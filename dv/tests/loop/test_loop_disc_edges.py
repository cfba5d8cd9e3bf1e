"""acg_loop: directed corner cases of the discriminators, bit-exact against the model.

Prompts on the axes and the diagonals in every quadrant, at full scale (-2^31, 2^31 - 1), at
the normalization thresholds (2^15 - 1, 2^15, 2^16), tiny (+-1) and zero (whose angle is 0);
consecutive epochs turned by a quarter, a half and almost half a cycle (FLL on both sides of the
Costas fold, the wide FLL's consecutive-quarter rule) and sign changes of the prompt (data
bits); early and late fingers equal, one of them zero, both zero, and at full scale (the DLL
ratio's limits and the divider's operand shift). Costas and pilot channels, with and without
the wide FLL, with the PLL, FLL and DLL terms all feeding the updates (coefficients of one unit
or less).
"""

import pyuvm

from acg_model import loop
from loop_test_base import LoopTestBase

FULL = (1 << 31) - 1
MIN = -(1 << 31)

PROMPTS = [
    (0, 0), (1, 0), (-1, 0), (0, 1), (0, -1), (1, 1), (-1, -1), (0, 0), (0, 0),
    (FULL, 0), (MIN, 0), (0, FULL), (0, MIN), (FULL, FULL), (MIN, MIN), (MIN, FULL), (FULL, MIN),
    ((1 << 15) - 1, 0), (1 << 15, 0), (-(1 << 15), 0), (1 << 16, -(1 << 16)), (-(1 << 15), 1),
    (12345, 0), (0, 12345), (-12345, 0), (0, -12345), (12345, 12345), (-12345, 12345),
    (-12345, -12345), (12345, -12345), (30000, 1), (-30000, 1), (-30000, -1), (30000, -1),
]
TURNS = [(20000, 0), (0, 20000), (-20000, 0), (0, -20000), (20000, 0), (-20000, 1),
         (20000, -1), (-20000, 0), (20000, 0), (-19999, 300), (19999, -300), (-6180, -19021),
         (-16180, 11756), (16180, 11756), (-6180, -19021), (20000, 0), (0, 0), (20000, 0)]
FINGERS = [((0, 0), (0, 0)), ((1000, 0), (1000, 0)), ((1000, 0), (0, 0)), ((0, 0), (0, 1000)),
           ((FULL, FULL), (MIN, MIN)), ((MIN, 0), (1, 0)), ((1, 1), (FULL, 0)),
           ((65535, 0), (65536, 0)), ((3, 4), (4, 3)), ((-7, 0), (0, 8))]


@pyuvm.test()
class LoopDiscEdgesTest(LoopTestBase):

    def epoch(self, chan, idx, prompt, early=(0, 0), late=(0, 0)):
        ep = self.random_epoch(chan, idx, bits=20, samples=4092)
        prm = self.engine.params[chan]
        ep["acc_i"][prm["fp"]], ep["acc_q"][prm["fp"]] = prompt
        ep["acc_i"][prm["fe"]], ep["acc_q"][prm["fe"]] = early
        ep["acc_i"][prm["fl"]], ep["acc_q"][prm["fl"]] = late
        return ep

    async def run_phase(self):
        self.raise_objection()
        await self.reset()
        rng = self.rng
        unit = [(1, 0)] * loop.NUM_COEFS
        sets = {0: (unit, loop.MODE_FLL_WIDE),
                1: ([(rng.randrange(1 << 16), rng.randrange(12, 30)) for _ in range(10)], 0)}
        chans = {0: 0, 1: 1, 2: 2, 3: 3} if self.NC > 4 else {0: 0, 1: 1}
        prm = {c: self.base_params(pilot=c % 2, fe=2, fp=0, fl=self.NF - 1, set_pull=c // 2,
                                   set_track=c // 2, set_long=c // 2,
                                   ratio=rng.getrandbits(20))
               for c in chans}
        await self.program(sets, prm)
        await self.release()
        lk = {"status": loop.LOCK_PESS}
        for c in chans:
            idx = 0
            for prompt in PROMPTS:
                await self.push(self.epoch(c, idx, prompt), lk)
                idx += 1
            for prompt in TURNS:
                await self.push(self.epoch(c, idx, prompt), lk)
                idx += 1
            for early, late in FINGERS:
                for swap in (False, True):
                    e, l_ = (late, early) if swap else (early, late)
                    await self.push(self.epoch(c, idx, (25000, -3000), e, l_), lk)
                    idx += 1
            await self.drain()
        self.final()
        self.drop_objection()
