"""acg_loop: the carrier loop at the edge of the supported Bp Tm range across the two-boundary
update delay, in closed loop.

Two channels with 20 ms epochs (20 code periods), at 35 dB-Hz without data bits, started 2 Hz off
with a 20 Hz/s Doppler ramp: a third-order PLL of 15 Hz (Bp Tm = 0.3, the specification's edge)
and a second-order PLL of 12 Hz (Bp Tm = 0.24), designed with the page's formulas for the delay
(the two loops that diverged when the zero-delay coefficients met the delay). The lock results
hold the tracking profile. Checks: every record and update bit-exact against the model; no
Costas slip after the first 100 epochs; the phase jitter about its mean below 1.6 times the
linear theory sqrt(Bp / (C/N0) (1 + 1 / (2 T C/N0))) / (2 pi); the third-order loop without a
static error on the ramp (below 0.02 cycle).
"""

import math

import numpy as np
import pyuvm

from acg_model import loop
from env.loop import loop_profiles as lp
from env.loop.loop_channel import LOCK_PESS, LockSource
from loop_test_base import LoopTestBase

EPOCHS = 300
T = 20e-3
CN0 = 35.0
LOOPS = ((True, 15.0), (False, 12.0))


@pyuvm.test()
class LoopBnTEdgeTest(LoopTestBase):
    MAX_CYCLES = 3_000_000

    async def run_phase(self):
        self.raise_objection()
        await self.reset()
        chans = self.rng.sample(range(self.NC), 2)
        sets = self.distinct_sets(2)
        defs = {s: lp.one_set(loop, bp=bp, third=third, t=T, ns=4092 * 20, bc=0.5)
                for s, (third, bp) in zip(sets, LOOPS)}
        await self.port.write_coefs(defs)
        runs = []
        for chan, s in zip(chans, sets):
            await self.port.write_channel(chan, lp.channel_params(loop, sets=(s, s, s)))
            ch = self.sky_channel(chan, cn0=CN0, doppler=2502.0, carr_hz=2500.0, seed=71 + s,
                                  tau0=0.05, bits=False, rate=20.0, periods=20)
            force = {e: LOCK_PESS for e in range(EPOCHS)}
            runs.append((ch, LockSource(force=force, epoch_periods=20)))
        await self.release()
        await self.closed_loop(runs, EPOCHS)
        self.final()
        c = 10.0 ** (CN0 / 10.0)
        for (ch, _src), (third, bp) in zip(runs, LOOPS):
            want = math.sqrt(bp / c * (1.0 + 1.0 / (2.0 * T * c))) / (2.0 * math.pi)
            be = ch.branch_errors(100)
            rms, mean = float(np.std(be)), float(np.mean(be))
            self.logger.info(f"{'third' if third else 'second'} order {bp} Hz at 20 ms: jitter "
                             f"{rms:.4f} cycle (theory {want:.4f}), mean {mean:+.4f}, lock "
                             f"points {sorted(ch.branches(100))}")
            assert len(ch.branches(100)) == 1, f"cycle slip at Bp T = {bp * T}"
            assert rms < 1.6 * want, (rms, want)
            if third:
                assert abs(mean) < 0.02, mean
        self.drop_objection()
