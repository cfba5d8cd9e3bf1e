"""acg_lock: C/N0 one second after the start, on channels at 25, 30, 35, 40 and 45 dB-Hz
(1 ms epochs, 20 ms data bits, symbol timing from the code so that the blocks lie within the
bits, the unit's reset parameters). Every output bit-exact against the model; the design's
estimate at the 1,000th epoch against the signal's true C/N0 and against the independent
floating-point estimator (acg_indep.lock_float, narrowband-wideband power ratio over the same
second). Prints `FIGURE lock_cn0_err_<n>dbhz <|error|> dB target <=1` for each point (the
25 dB-Hz point is reported, not asserted: the target is stated for 30 to 45 dB-Hz)."""

import pyuvm

from acg_indep import lock_float as lf
from acg_model import lock
from lock_test_base import LockTestBase

POINTS = (25.0, 30.0, 35.0, 40.0, 45.0)
EPOCHS = 1000


@pyuvm.test()
class LockCn0Test(LockTestBase):
    SEED = 21

    async def run_phase(self):
        self.raise_objection()
        await self.start()
        sigs = {}
        for n, cn0 in enumerate(POINTS):
            chan = (3 * n + 1) % self.NC
            sigs[chan] = (cn0, self.signal(EPOCHS, cn0_dbhz=cn0, bit_offset=(7 * n + 3) % 20,
                                           phase0=0.04 * n, seed=900 + n))
            await self.program(chan, **self.params(sigs[chan][1]))
        await self.send_channels([s.epochs(c, gen=3) for c, (_, s) in sigs.items()])
        self.final()
        suffix = "" if self.cfg_name == "handset" else "_w"
        failures = []
        for chan, (cn0, sig) in sigs.items():
            outs = self.outputs(chan)
            assert len(outs) == EPOCHS
            last = outs[-1][1]
            got = last["cn0"] / 256.0
            i, q = sig.prompt()
            flt = lf.cn0_nwpr(i, q, start=sig.bit_offset)
            err = abs(got - cn0)
            self.report(f"FIGURE lock_cn0_err_{int(cn0)}dbhz{suffix} {err:.2f} dB target <=1")
            self.report(f"channel {chan}: {cn0:.0f} dB-Hz, the design {got:.2f}, the float "
                        f"estimator {flt:.2f} dB-Hz")
            if cn0 < 30.0:
                continue
            if err > 1.0:
                failures.append(f"{cn0:.0f} dB-Hz: the design reads {got:.2f}")
            if abs(got - flt) > 1.0:
                failures.append(f"{cn0:.0f} dB-Hz: the design {got:.2f}, float {flt:.2f}")
            if not (last["status"] & lock.ST_CODE and last["status"] & lock.ST_CN0_VALID):
                failures.append(f"{cn0:.0f} dB-Hz: no code lock after one second")
        assert not failures, "; ".join(failures)
        self.drop_objection()
