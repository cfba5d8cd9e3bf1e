"""acg_loop: the DLL slope for a narrow and a wide early-late spacing, in closed loop.

Two channels with early and late fingers Dc = 0.1 and Dc = 1 chip apart, started with a code
error of 0.4 Dc/2 (inside the linear range |tau| <= Dc/2 of a triangular peak) and the carrier
aligned; a first-order DLL of Bc = 4 Hz designed with the unit page's slope g = (2 - Dc)/2
chips per unit of (E - L)/(E + L) (for a triangular peak (E - L)/(E + L) = 2 tau / (2 - Dc); the
earlier guidance, about Dc/2, made the Dc = 0.1 loop 19 times slower). A first-order loop of
bandwidth Bc pulls the error in with the time constant 1 / (4 Bc) = 62.5 ms. Checks: every
record and update bit-exact against the model; for both spacings the code error falls to 1/e of
its start within 62.5 ms +- 25 % and ends below 0.05 Dc.
"""

import math

import numpy as np
import pyuvm

from acg_model import loop
from env.loop import loop_profiles as lp
from env.loop.loop_channel import LOCK_PESS, LockSource
from loop_test_base import LoopTestBase

EPOCHS = 400
BC = 4.0
SPACINGS = (0.1, 1.0)


@pyuvm.test()
class LoopDllSlopeTest(LoopTestBase):
    MAX_CYCLES = 3_000_000

    async def run_phase(self):
        self.raise_objection()
        await self.reset()
        chans = self.rng.sample(range(self.NC), 2)
        sets = self.distinct_sets(2)
        defs = {s: lp.one_set(loop, bp=15.0, third=True, bc=BC, spacing=dc)
                for s, dc in zip(sets, SPACINGS)}
        await self.port.write_coefs(defs)
        runs = []
        for chan, s, dc in zip(chans, sets, SPACINGS):
            await self.port.write_channel(chan, lp.channel_params(loop, sets=(s, s, s)))
            ch = self.sky_channel(chan, cn0=50, doppler=2500.0, carr_hz=2500.0, seed=51,
                                  tau0=0.4 * dc / 2.0, bits=False, spacing=dc)
            runs.append((ch, LockSource(force={e: LOCK_PESS for e in range(EPOCHS)})))
        await self.release()
        await self.closed_loop(runs, EPOCHS)
        self.final()
        for (ch, _src), dc in zip(runs, SPACINGS):
            tau = ch.code_errors()
            start = tau[0]
            below = next((k for k, x in enumerate(tau) if abs(x) <= abs(start) / math.e), None)
            t_e = None if below is None else below * 1e-3
            self.logger.info(f"Dc = {dc}: code error {start:.4f} chip at the start, 1/e after "
                             f"{t_e} s (design 1 / (4 Bc) = {1 / (4 * BC):.4f} s), "
                             f"{tau[-1]:+.5f} chip at the end")
            assert t_e is not None and abs(t_e - 1 / (4 * BC)) <= 0.25 / (4 * BC), \
                f"Dc = {dc}: the code loop's time constant is {t_e} s"
            assert float(np.abs(tau[-100:]).max()) < 0.05 * dc
        self.drop_objection()
