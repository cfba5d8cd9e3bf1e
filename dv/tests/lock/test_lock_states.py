"""acg_lock: lock states against the independent floating-point detectors
(acg_indep.lock_float) and the signal's truth over one second of epochs: a locked signal at 40
and 35 dB-Hz (optimistic, pessimistic and code lock set and kept, the phase lock indicators
equal to the float detector's on at least 99 % of the epochs), noise alone (never pessimistic
lock nor code lock, the float detector agreeing), a carrier held an eighth of a cycle off (code
lock without phase lock). Every output bit-exact against the model."""

import numpy as np
import pyuvm

from acg_indep import lock_float as lf
from acg_model import lock
from lock_test_base import LockTestBase

EPOCHS = 1000
CASES = {
    "locked_40": dict(cn0_dbhz=40.0, phase0=0.03, jitter_cycles=0.0005),
    "locked_35": dict(cn0_dbhz=35.0, phase0=-0.02, jitter_cycles=0.0005),
    "noise": dict(cn0_dbhz=None),
    "quadrature": dict(cn0_dbhz=45.0, phase0=0.125),
}


@pyuvm.test()
class LockStatesTest(LockTestBase):
    SEED = 41

    async def run_phase(self):
        self.raise_objection()
        await self.start()
        sigs = {}
        for n, (name, kw) in enumerate(CASES.items()):
            chan = (2 * n + 1) % self.NC
            sigs[chan] = (name, self.signal(EPOCHS, bit_offset=5 * n, seed=1100 + n, **kw))
            await self.program(chan, **self.params(sigs[chan][1]))
        await self.send_channels([s.epochs(c, gen=1) for c, (_, s) in sigs.items()])
        self.final()
        shift = 2 ** lock.prompt_shift_for(4000.0)
        problems = []
        for chan, (name, sig) in sigs.items():
            st = np.array([lk["status"] for _, lk in self.outputs(chan)])
            opt, pess = (st & lock.ST_OPT) > 0, (st & lock.ST_PESS) > 0
            code = (st & lock.ST_CODE) > 0
            i, q = sig.prompt()
            tr = lf.phase_lock(i / shift, q / shift)
            agree = min((opt == tr.opt).mean(), (pess == tr.pess).mean())
            self.report(f"{name} (channel {chan}): optimistic {opt.mean():.3f}, pessimistic "
                        f"{pess.mean():.3f}, code lock {code.mean():.3f} of the epochs; "
                        f"agreement with the float detector {agree:.3f}")
            if name.startswith("locked"):
                ok = opt[5:].all() and pess[100:].all() and code[-1] and agree >= 0.99
            elif name == "noise":
                ok = not pess.any() and not code.any() and not tr.pess.any()
            else:
                ok = not pess[100:].any() and not tr.pess[100:].any() and code[-1]
            if not ok:
                problems.append(name)
        assert not problems, f"lock states wrong for {problems}"
        self.drop_objection()
