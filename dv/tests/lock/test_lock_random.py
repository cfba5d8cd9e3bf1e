"""acg_lock: random traffic on many channels of every lane (all of the wearable's 8, 24 of the
handset's), random parameters of every mode and random global settings, in three rounds of
epochs with, between rounds, restarts by epoch_idx = 0 and by a new generation, re-programmed,
disabled and RESET channels, new global settings and interrupt enables, LOCK_CHG clears; every
output bit-exact against the model, LOCK_STAT, LOCK_CHG and LOCK_EPOCHS read back against it,
and the lock-change events counted against the model's."""

import pyuvm

from acg_model import lock
from lock_random import random_globals, random_params, random_signal_kw
from lock_test_base import SIGMA, LockTestBase

ROUND_EPOCHS = 160


@pyuvm.test()
class LockRandomTest(LockTestBase):
    SEED = 11
    ROUNDS = 3

    async def run_phase(self):
        self.raise_objection()
        await self.start()
        rng = self.rng
        nch = min(self.NC, 24)
        chans = sorted(rng.sample(range(self.NC), nch))
        gens = {c: rng.randrange(16) for c in chans}
        sigs = {}
        idx = {c: 0 for c in chans}
        for rnd in range(self.ROUNDS):
            for off, val in random_globals(rng).items():
                await self.set_global(off, val)
            for w in range(max(1, self.NC // 32)):
                await self.regs.checked(lock.REG_LOCK_IEN + 4 * w, True, rng.getrandbits(32))
            for c in chans:
                what = rng.random()
                if rnd == 0 or what < 0.3:
                    prm = random_params(rng, self.NF, SIGMA)
                    await self.program(c, **prm)
                    sigs[c] = self.signal(ROUND_EPOCHS * self.ROUNDS,
                                          **random_signal_kw(rng, prm))
                    idx[c] = 0
                elif what < 0.45:
                    await self.command(lock.CMD_RESET << 8 | c)
                elif what < 0.6:
                    gens[c] = (gens[c] + 1) % 16
                elif what < 0.7:
                    idx[c] = 0
            streams = []
            for c in chans:
                first = rnd * ROUND_EPOCHS
                streams.append(sigs[c].epochs(c, gen=gens[c], first_idx=first,
                                              last_idx=first + ROUND_EPOCHS, idx_base=idx[c]))
                idx[c] += ROUND_EPOCHS
            await self.send_channels(streams)
            for w in range(self.NC // 4):
                await self.regs.checked(lock.REG_LOCK_STAT + 4 * w, False)
            for w in range(max(1, self.NC // 32)):
                chg = await self.regs.read(lock.REG_LOCK_CHG + 4 * w)
                await self.regs.checked(lock.REG_LOCK_CHG + 4 * w, True,
                                        chg & rng.getrandbits(32))
            await self.regs.checked(lock.REG_LOCK_EPOCHS, False)
        self.final()
        events = int(self.dut.evt_count_o.value)
        assert events == self.model.events, \
            f"{events} lock-change events, the model {self.model.events}"
        self.report(f"{self.model.events} lock-change events; "
                    f"{len(self.model.change_log)} status changes")
        self.drop_objection()
