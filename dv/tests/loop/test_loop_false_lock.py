"""acg_loop: the lock unit's false-lock correction, in closed loop.

A channel runs 50 Hz off the carrier (as after a lock on a data sideband), with the lock results
holding the tracking profile: the third-order 15 Hz PLL alone does not pull in 50 Hz. At epoch
300 the lock results carry false_lock with fll_corr and carr_corr = -50 Hz in NCO-word units:
the engine re-bases with the correction (its update is the epoch's words plus carr_corr, the
record's fll_corr is 1) and the PLL then locks. Checks: every record and update bit-exact
against the model; the update at the correction; lock on one Costas point over the last 400
epochs, the carrier within 1 Hz.
"""

import numpy as np
import pyuvm

from acg_model import loop
from env.loop import loop_profiles as lp
from env.loop.loop_channel import LOCK_FALSE, LOCK_PESS, LockSource, hz_word
from loop_test_base import LoopTestBase

EPOCHS = 900
CORR_AT = 300


@pyuvm.test()
class LoopFalseLockTest(LoopTestBase):
    MAX_CYCLES = 3_000_000

    async def run_phase(self):
        self.raise_objection()
        await self.reset()
        s = self.rng.randrange(self.engine.loop_sets)
        chan = self.rng.randrange(self.NC)
        track = lp.recommended_sets(loop)[1]
        await self.program({s: track}, {chan: lp.channel_params(loop, sets=(s, s, s))})
        ch = self.sky_channel(chan, cn0=45, doppler=2500.0, carr_hz=2550.0, seed=121,
                              chip_doppler=2500.0, tau0=0.05, bits=False)
        corr = (-hz_word(50.0)) & 0xFFFF_FFFF
        force = {e: LOCK_PESS | (LOCK_FALSE if e == CORR_AT else 0) for e in range(EPOCHS)}
        await self.release()
        await self.closed_loop([(ch, LockSource(force=force, corrections={CORR_AT: corr}))],
                               EPOCHS)
        self.final()
        out = self.sb.results[CORR_AT][2]
        assert out["trace"]["init"] and out["record"]["lock"]["fll_corr"] == 1
        assert out["update"]["carr_rate"] == (ch.words[CORR_AT][1] + corr) % 2 ** 32
        assert len(ch.branches(CORR_AT - 50, CORR_AT)) > 1, "the PLL should not hold 50 Hz"
        assert len(ch.branches(EPOCHS - 400)) == 1, "no lock after the correction"
        assert abs(float(np.mean(ch.freq_errors(EPOCHS - 400)))) < 1.0
        self.drop_objection()
