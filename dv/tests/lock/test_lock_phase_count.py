"""acg_lock: the phase-lock counting convention of the unit page, checked on the epoch it
changes, with the expected epochs written here from the page's rule (and every output
bit-exact against the model). Prompts of |Ip| = 400 (F stays below 16 x 266) then prompts of
|Qp| = 32767 (F below 0 at the first one):

* defaults (LP = 50, LO = 240): optimistic from the first good epoch; pessimistic from the 50th
  consecutive good epoch (epoch 49), lost on the first bad epoch (300); optimistic still set on
  the 239th consecutive bad epoch (538), lost on the 240th (539);
* LP = 3, LO = 5: pessimistic from epoch 2, optimistic lost on epoch 304;
* LP = 0, LO = 0: both equal to good;
* the same on a second channel whose prompts have the opposite signs (|x| is used)."""

import pyuvm

from acg_model import lock
from lock_test_base import LockTestBase

GOOD, BAD = 300, 300


def expected(lp, lo):
    opt = [True] * GOOD + [n < lo - 1 for n in range(BAD)]
    pess = [n >= lp - 1 for n in range(GOOD)] + [False] * BAD
    return opt, pess


@pyuvm.test()
class LockPhaseCountTest(LockTestBase):
    SEED = 61

    async def run_phase(self):
        self.raise_objection()
        await self.start()
        problems = []
        for gen, (lp, lo) in enumerate(((50, 240), (3, 5), (0, 0))):
            await self.set_global(lock.REG_LOCK_CNT, lp | lo << 16)
            chans = (1, self.NC - 1)
            streams = []
            for chan, sign in zip(chans, (1, -1)):
                await self.program(chan, **self.params(mode=0, ps=4))
                prompts = [(sign * 400, 0)] * GOOD + [(0, -sign * 32767)] * BAD
                streams.append(self.prompt_epochs(chan, prompts, ps=4, gen=gen))
            await self.send_channels(streams)
            want_opt, want_pess = expected(lp, lo)
            for chan in chans:
                outs = self.outputs(chan)[-GOOD - BAD:]
                opt = [bool(lk["status"] & lock.ST_OPT) for _, lk in outs]
                pess = [bool(lk["status"] & lock.ST_PESS) for _, lk in outs]
                for name, got, want in (("optimistic", opt, want_opt),
                                        ("pessimistic", pess, want_pess)):
                    if got != want:
                        k = next(n for n in range(len(got)) if got[n] != want[n])
                        problems.append(f"LP {lp} LO {lo} channel {chan}: {name} lock "
                                        f"{got[k]} at epoch {k}, the page's rule {want[k]}")
        self.final()
        assert not problems, "; ".join(problems)
        self.drop_objection()
