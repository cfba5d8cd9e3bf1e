"""acg_loop: host aiding across every re-base (RESET, override on and off, enable off and on, a
host shadow commit and a START whose words include the aiding), in closed loop.

The signal's Doppler is 2,550 Hz; the host gives +50 Hz of it as carrier aiding (HC), so the
base words are at 2,500 Hz and the words the channel runs with, base plus aiding, at 2,550 Hz.
After each event the engine re-bases on the words the epoch ran with; the specification takes
HC out of them, so the next updates reproduce the words, not the words plus 50 Hz (the earlier
design's double count moved the channel to +100 Hz and lost lock). Events once locked (epochs):
RESET (700), override on with the words in force (900) and off (1000), enable off (1200) and on
(1300), a host commit of the words in force, flag shadow_host (1500), a START with the words in
force (1700; a new run generation: the stopped run's last updates are dropped, the lock results
restart). Checks: every record and update bit-exact against the model; the carrier's 25-epoch
mean within 3 Hz of the truth after every event (8 Hz while the loop is disabled and just
after: the channel holds the last words, a few hertz off); no Costas slip while the loop runs
(across RESET and the commit; the loop re-acquires after the override and the disabled window,
in which the phase is not tracked); locked at the end.
"""

import numpy as np
import pyuvm

from acg_model import loop
from env.loop import loop_profiles as lp
from env.loop.loop_channel import LockSource, hz_word
from loop_test_base import LoopTestBase

EPOCHS = 2100
DOPPLER = 2550.0
AID = hz_word(50.0)


@pyuvm.test()
class LoopAidingTest(LoopTestBase):
    MAX_CYCLES = 3_000_000

    async def run_phase(self):
        self.raise_objection()
        await self.reset()
        sets = self.distinct_sets()
        chan = self.rng.randrange(self.NC)
        prm = lp.channel_params(loop, sets=sets, carr_aid=AID)
        await self.program(lp.recommended_sets(loop, sets), {chan: prm})
        ch = self.sky_channel(chan, cn0=40, doppler=DOPPLER, carr_hz=DOPPLER, seed=31,
                              tau0=0.1)
        src = LockSource()
        port = self.port

        async def ctrl(**change):
            await port.write_channel(chan, dict(self.engine.params[chan], **change), (0,))

        async def override_on():
            code_w, carr_w = ch.in_force(ch.epoch)
            await port.write_channel(chan, dict(self.engine.params[chan], carr_ovr=carr_w,
                                                code_ovr=code_w), (3,))
            await ctrl(override=1)

        async def commit():
            code_w, carr_w = ch.in_force(ch.epoch)
            ch.host_commit(ch.epoch, code_w, carr_w)

        async def start():
            code_w, carr_w = ch.in_force(ch.epoch)
            ch.restart(code_w, carr_w)
            src.__init__()

        events = {700: lambda: port.command(loop.cmd_word(loop.CMD_RESET, chan)),
                  900: override_on, 1000: lambda: ctrl(override=0),
                  1200: lambda: ctrl(enable=0), 1300: lambda: ctrl(enable=1),
                  1500: commit, 1700: start}
        await self.release()
        await self.closed_loop([(ch, src)], EPOCHS, events)
        self.final()
        f = ch.freq_errors()
        for e in sorted(events):
            jump = float(np.mean(f[e + 2:e + 27]))
            # With the loop disabled the channel holds the last words, the controller's last
            # phase correction included: a few hertz, frozen, which the loop pulls back after
            # it is enabled again.
            limit = 8.0 if e in (1200, 1300) else 3.0
            self.logger.info(f"event at epoch {e}: carrier {jump:+.2f} Hz in the next 25 epochs")
            assert abs(jump) < limit, f"carrier {jump:+.1f} Hz off after the event at epoch {e}"
        # While the loop runs it must not slip (RESET and the commit included); with the
        # override on or the loop disabled the carrier is not tracked and the phase drifts, so
        # the loop re-acquires after each of those windows (50 epochs allowed).
        for first, last in ((650, 900), (1050, 1200), (1350, 1700)):
            assert len(ch.branches(first, last)) == 1, \
                f"Costas slip in epochs {first} .. {last}: {sorted(ch.branches(first, last))}"
        assert len(ch.branches(EPOCHS - 200)) == 1
        assert float(np.sqrt(np.mean(ch.branch_errors(EPOCHS - 200) ** 2))) < 0.05
        self.drop_objection()
