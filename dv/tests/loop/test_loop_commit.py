"""acg_loop: a host shadow commit is not undone by the loop, and a loop update of a stopped run
does not reach the run after a re-START, in closed loop.

Channel A tracks (no aiding); at epoch 800 the host commits carrier words 8 Hz away from those
in force (a deliberate change, as after an external frequency estimate): the epoch that runs
with the committed words re-bases the loop on them, its update (for two boundaries later)
carries them exactly, and the update computed from the epoch before the commit, on the old
base, is stale: the channel state RAM drops it (modelled by the channel here: it applies no
loop update at the boundary after a commit). Channel B is re-STARTed at epoch 800 with the
words in force: a new run generation; the updates the engine computed from the stopped run's
last epochs carry the old generation and are dropped; the new run's first epoch (index 0)
re-bases. Checks: every record and update bit-exact against the model; the update from A's
commit epoch equals the committed words; A's carrier never returns to the words before the
commit (the words of the commit epoch and of the two after it are the committed ones exactly);
B's updates after the START carry the new generation; both channels locked at the end.
"""

import numpy as np
import pyuvm

from acg_model import loop
from env.loop import loop_profiles as lp
from env.loop.loop_channel import LockSource, hz_word, word_hz
from loop_test_base import LoopTestBase

EPOCHS = 1400
AT = 800


@pyuvm.test()
class LoopCommitTest(LoopTestBase):
    MAX_CYCLES = 3_000_000

    async def run_phase(self):
        self.raise_objection()
        await self.reset()
        sets = self.distinct_sets()
        chan_a, chan_b = self.rng.sample(range(self.NC), 2)
        await self.port.write_coefs(lp.recommended_sets(loop, sets))
        for chan in (chan_a, chan_b):
            await self.port.write_channel(chan, lp.channel_params(loop, sets=sets))
        ch_a = self.sky_channel(chan_a, cn0=45, doppler=2500.0, carr_hz=2500.0, seed=61,
                                tau0=0.1)
        ch_b = self.sky_channel(chan_b, cn0=45, doppler=2500.0, carr_hz=2500.0, seed=62,
                                tau0=0.1)
        src_b = LockSource()
        runs = [(ch_a, LockSource()), (ch_b, src_b)]
        committed = {}

        async def act():
            code_w, carr_w = ch_a.in_force(ch_a.epoch)
            committed["a"] = (code_w, (carr_w + hz_word(8.0)) % 2 ** 32)
            ch_a.host_commit(ch_a.epoch, *committed["a"])
            code_w, carr_w = ch_b.in_force(ch_b.epoch)
            ch_b.restart(code_w, carr_w)
            src_b.__init__()

        await self.release()
        await self.closed_loop(runs, EPOCHS, {AT: act})
        self.final()
        res_a = [r for r in self.sb.results if r[0]["chan"] == chan_a]
        out = res_a[AT][2]
        assert out["trace"]["init"], "the commit epoch must re-base"
        assert (out["update"]["code_rate"], out["update"]["carr_rate"]) == committed["a"]
        for e in (AT, AT + 1, AT + 2):
            got = ch_a.in_force(e)
            assert got == committed["a"], \
                f"epoch {e} ran on {word_hz(got[1]):.2f} Hz, not the committed " \
                f"{word_hz(committed['a'][1]):.2f} Hz: the commit was undone"
        gens_b = {r[2]["update"]["gen"] for r in self.sb.results[-200:]
                  if r[0]["chan"] == chan_b and r[2]["update"] is not None}
        assert gens_b == {ch_b.gen}, f"channel B updates of generations {gens_b}"
        for ch in (ch_a, ch_b):
            assert len(ch.branches(EPOCHS - 200)) == 1
            assert float(np.sqrt(np.mean(ch.branch_errors(EPOCHS - 200) ** 2))) < 0.05
        self.drop_objection()
