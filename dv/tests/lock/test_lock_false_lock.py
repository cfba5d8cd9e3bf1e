"""acg_lock: false-frequency-lock detection where the unit page says it works: the 25 Hz data
sideband lock at 50 dB-Hz (both signs) is flagged at the end of the first decision period
(epoch 1,005: NFL = 50 valid symbols after the short first one), with the false_lock bit and a
correction of the correction word towards the residual frequency the floating-point reference
measures; a true lock and a 5 Hz error at 40 dB-Hz are never flagged. Every output bit-exact
against the model."""

import pyuvm

from lock_sideband import CORR, corrections, judge, sideband_signal
from lock_test_base import LockTestBase

EPOCHS = 1100
CASES = (("sideband_+25_50dbhz", 25.0, 50.0), ("sideband_-25_50dbhz", -25.0, 50.0),
         ("true_lock_40dbhz", 0.0, 40.0), ("error_5hz_40dbhz", 5.0, 40.0))


@pyuvm.test()
class LockFalseLockTest(LockTestBase):
    SEED = 51

    async def run_phase(self):
        self.raise_objection()
        await self.start()
        sigs = {}
        for n, (name, freq, cn0) in enumerate(CASES):
            chan = (n + 2) % self.NC
            sigs[chan] = (name, freq, sideband_signal(self, freq, cn0, 6, 1200 + n, EPOCHS))
            await self.program(chan, **self.params(sigs[chan][2], fl_en=1, fl_auto=1, corr=CORR))
        await self.send_channels([s.epochs(c, gen=2) for c, (_, _, s) in sigs.items()])
        self.final()
        problems = []
        for chan, (name, freq, sig) in sigs.items():
            outs = self.outputs(chan)
            problems += judge(self, name, sig, outs, freq)
            if abs(freq) >= 20.0 and [k for k, _ in corrections(outs)] != [1005]:
                problems.append(f"{name}: corrections at {corrections(outs)}, not at 1005")
        assert not problems, "; ".join(problems)
        self.drop_objection()
