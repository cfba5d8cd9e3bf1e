"""acg_loop: a data-bit change during the PLL pull-in with a third-order loop causes no Costas
slip (a corner case of the requirements).

Two channels on the same kind of signal, 25 Hz off, with a constant data bit but one change at
the first bit edge where the carrier is still more than 1 Hz off (found on a run of the model
without the change): one Costas channel (pilot = 0) and one four-quadrant channel (pilot = 1,
which is data sensitive and must move by half a cycle: the slip measure can fail). The pull-in
set runs a third-order PLL of 15 Hz with the wide FLL. Closed loop through the design,
bit-exact against the model. Checks: the Costas channel stays on the lock point the run
without the change ends on, from the change on, and locks; the pilot channel does not.
"""

import numpy as np
import pyuvm

from acg_model import loop
from env.loop import loop_profiles as lp
from env.loop.loop_channel import LockSource, run_model
from loop_test_base import LoopTestBase

EPOCHS = 900
DOPPLER = 2500.0


@pyuvm.test()
class LoopDataFlipTest(LoopTestBase):
    MAX_CYCLES = 3_000_000

    def channel(self, chan, flip=None):
        ch = self.sky_channel(chan, cn0=40, doppler=DOPPLER + 25.0, carr_hz=DOPPLER,
                              seed=101, tau0=0.05, bits=False)
        if flip is not None:
            ch.sig.bits = np.where(np.arange(4000) * 20 >= flip, -1.0, 1.0)
        return ch

    async def run_phase(self):
        self.raise_objection()
        await self.reset()
        sets = self.distinct_sets()
        defs = lp.recommended_sets(loop, sets, pull_third=True, pull_bp=15.0)
        chans = self.rng.sample(range(self.NC), 2)
        await self.port.write_coefs(defs)
        for chan, pilot in zip(chans, (0, 1)):
            await self.port.write_channel(chan, lp.channel_params(loop, sets=sets, pilot=pilot))
        # Where the change falls: a model run without it (the Costas channel).
        probe_eng = loop.LoopEngine(self.cfg["name"])
        lp.program_model(loop, probe_eng, chans[0], defs,
                         lp.channel_params(loop, sets=sets, band=self.engine.params[chans[0]]
                                           ["band"]))
        probe = self.channel(chans[0])
        run_model(probe, probe_eng, EPOCHS, LockSource())
        fe = np.abs(probe.freq_errors())
        flip = next(20 * k for k in range(1, 40) if fe[20 * k] > 1.0 and fe[20 * k + 20] < 3.0)
        final = sorted(probe.branches(EPOCHS - 100))
        self.logger.info(f"data-bit change at epoch {flip} (carrier {fe[flip]:.1f} Hz off)")
        runs = [(self.channel(chan, flip), LockSource()) for chan in chans]
        await self.release()
        await self.closed_loop(runs, EPOCHS)
        self.final()
        costas, pilot = runs[0][0], runs[1][0]
        assert abs(costas.freq_errors()[flip]) > 1.0, "the change must fall during the pull-in"
        assert sorted(costas.branches(flip - 5)) == final, \
            f"Costas slip after the data-bit change: {sorted(costas.branches(flip - 5))}"
        be = costas.branch_errors(EPOCHS - 200)
        assert float(np.sqrt(np.mean(be ** 2))) < 0.05
        assert len(pilot.branches(flip - 5)) >= 2, "a four-quadrant PLL should slip"
        self.drop_objection()
