"""acg_lock: false-frequency-lock detection of the 25 Hz data sideband lock at 40 dB-Hz (both
signs, and the phase 0.05 cycle off the bits' centre), the case of the tracking-loop thesis's
false-lock detector on GPS L1 C/A: the floating-point reference measures the 25 Hz residual;
the design must flag the lock at the end of the first decision period (epoch 1,019 at the
latest, the unit page's "Detection time and false alarms"), with a correction towards it.
Every output bit-exact against the model."""

import pyuvm

from lock_sideband import CORR, judge, sideband_signal
from lock_test_base import LockTestBase

EPOCHS = 2100


@pyuvm.test()
class LockFalseLock40Test(LockTestBase):
    SEED = 52

    async def run_phase(self):
        self.raise_objection()
        await self.start()
        sigs = {}
        for n, (freq, skew) in enumerate(((25.0, 0.0), (-25.0, 0.0), (25.0, 0.05))):
            chan = (n + 1) % self.NC
            sig = sideband_signal(self, freq, 40.0, 9, 1300 + n, EPOCHS, skew)
            sigs[chan] = (f"sideband_{freq:+.0f}_skew_{skew}", freq, sig)
            await self.program(chan, **self.params(sig, fl_en=1, fl_auto=1, corr=CORR))
        await self.send_channels([s.epochs(c, gen=5) for c, (_, _, s) in sigs.items()])
        self.final()
        problems = []
        for chan, (name, freq, sig) in sigs.items():
            problems += judge(self, name, sig, self.outputs(chan), freq)
        assert not problems, "; ".join(problems)
        self.drop_objection()
