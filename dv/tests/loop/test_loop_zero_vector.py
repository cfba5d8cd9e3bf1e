"""acg_loop: a zero prompt has no angle: it gives no phase or frequency error.

Channels of every profile kind (Costas, pilot, with the wide FLL) are programmed with gains
that make any phase or frequency error move the carrier word; after a few epochs with a signal,
the prompt becomes exactly zero (a signal blocked, the accumulators of an empty epoch) and later
comes back. The earlier design's CORDIC gave the zero vector +0.277 cycle: a +100 degree phase
error or a +277 Hz FLL kick at 1 ms. Checks: every record and update bit-exact against the model;
the records of the zero epochs show pll_disc = 0, and every epoch after the first zero one
whose previous prompt was zero too shows fll_disc = 0; the carrier word of each update from a
zero epoch moves by less than 10 Hz from the one before (a 0.277-cycle kick would move it by
about 277 Hz).
"""

import pyuvm

from acg_model import loop
from env.loop import loop_profiles as lp
from env.loop.loop_channel import hz_word
from loop_test_base import LoopTestBase

ZEROS = range(6, 16)


@pyuvm.test()
class LoopZeroVectorTest(LoopTestBase):

    async def run_phase(self):
        self.raise_objection()
        await self.reset()
        sets = self.distinct_sets(2)
        wide = lp.one_set(loop, bp=15.0, third=True, bf=10.0, mode=loop.MODE_FLL_WIDE)
        plain = lp.one_set(loop, bp=15.0, third=False, bf=10.0)
        await self.port.write_coefs({sets[0]: wide, sets[1]: plain})
        chans = self.rng.sample(range(self.NC), min(4, self.NC))
        kinds = [(0, sets[0]), (1, sets[0]), (0, sets[1]), (1, sets[1])][:len(chans)]
        for chan, (pilot, s) in zip(chans, kinds):
            await self.port.write_channel(chan, lp.channel_params(loop, pilot=pilot,
                                                                  sets=(s, s, s)))
        await self.release()
        lk = {"status": loop.LOCK_PESS}
        for e in range(24):
            for chan in chans:
                ep = self.random_epoch(chan, e, code_rate=0x4000_0000, carr_rate=0x0100_0000,
                                       bits=0, samples=4092)
                if e not in ZEROS:
                    ep["acc_i"][1], ep["acc_q"][1] = 30000 - 50 * e, 2000 + 100 * e
                await self.push(ep, lk)
            await self.drain()
        self.final()
        last = {}
        limit = hz_word(10.0)
        for ep, _lk, out in self.sb.results:
            e, chan = ep["epoch_idx"], ep["chan"]
            carr = out["update"]["carr_rate"]
            if e in ZEROS:
                assert out["record"]["pll_disc"] == 0, (chan, e)
                if e - 1 in ZEROS:
                    assert out["record"]["fll_disc"] == 0, (chan, e)
                step = abs((carr - last[chan] + 2 ** 31) % 2 ** 32 - 2 ** 31)
                assert step < limit, f"channel {chan} epoch {e}: the carrier word moved {step}"
            last[chan] = carr
        self.drop_objection()
