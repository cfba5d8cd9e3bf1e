"""acg_loop: carrier aiding of the code with a signed ratio on a spectrally inverted front end,
in closed loop.

The physical Doppler is -4,000 Hz; the inverted front end shows the carrier at +4,000 Hz while
the code keeps the Doppler's sign. The acquisition left the carrier 400 Hz off (words at
+4,400 Hz, code at the chip rate of -4,400 Hz), so the code must follow the carrier loop's
correction FC scaled by R = -1/1540 (-10,894 x 2^-24); the earlier unsigned ratio could not
express it. A narrow first-order DLL (0.5 Hz) cannot follow the code Doppler error of a wrong
aiding alone. Checks: every record and update bit-exact against the model; the carrier locked
at the end and the code error below 0.05 chip over the last 500 epochs.
"""

import numpy as np
import pyuvm

from acg_model import loop
from env.loop import loop_profiles as lp
from env.loop.loop_channel import LockSource
from loop_test_base import LoopTestBase

EPOCHS = 2200


@pyuvm.test()
class LoopInvertedTest(LoopTestBase):
    MAX_CYCLES = 3_000_000

    async def run_phase(self):
        self.raise_objection()
        await self.reset()
        sets = self.distinct_sets()
        chan = self.rng.randrange(self.NC)
        prm = lp.channel_params(loop, sets=sets, ratio=-loop.RATIO_L1)
        await self.program(lp.recommended_sets(loop, sets, bc_pull=0.5, bc=0.5), {chan: prm})
        ch = self.sky_channel(chan, cn0=45, doppler=-4000.0, carr_hz=4400.0, seed=111,
                              chip_doppler=-4400.0, tau0=0.0, inverted=True)
        await self.release()
        await self.closed_loop([(ch, LockSource())], EPOCHS)
        self.final()
        worst = float(np.abs(ch.code_errors(EPOCHS - 500)).max())
        self.logger.info(f"code error over the last 500 epochs: {worst:.4f} chip; lock points "
                         f"{sorted(ch.branches(EPOCHS - 300))}")
        assert len(ch.branches(EPOCHS - 300)) == 1
        assert worst < 0.05, f"code error {worst:.3f} chip with the signed aiding ratio"
        self.drop_objection()
