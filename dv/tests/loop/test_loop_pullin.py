"""acg_loop: closed-loop pull-in from +-400 Hz and half a chip, through tracking to the long
coherent integration, with the profiles driven by the lock results.

Two channels on GPS L1 C/A signals at 40 dB-Hz with random data bits and code Doppler, started
+400 Hz and -400 Hz off a 2,500 Hz Doppler and half a chip off (the requirement's pull-in range
of at least +-400 Hz at 1 ms epochs as the unit page states it, beyond the data-safe FLL's
+-250 Hz), run in closed loop through the design: each epoch's accumulators are formed at the
accumulator level (dv/env/loop/loop_channel.py) with the NCO words the design wrote, applied two
boundaries after their epoch. The lock results are driven directly: the phase lock detectors
of the thesis on the prompts (pull-in until the pessimistic lock, then tracking), bit
synchronization from epoch 1300 with the symbol ends at the true bit edges (then the long
integration over 20 ms bits with its hold updates). The unit page's recommended profiles, on
random distinct sets. Checks: every record and update bit-exact against the model; both
channels locked on one Costas point at the end (phase error below 0.05 cycle rms over the last
300 epochs, code error below 0.05 chip), in the long profile, the carrier within 1 Hz of the
truth.
"""

import numpy as np
import pyuvm

from acg_model import loop
from env.loop import loop_profiles as lp
from env.loop.loop_channel import LockSource
from loop_test_base import LoopTestBase

EPOCHS = 1800
SYNC = 1300
DOPPLER = 2500.0


@pyuvm.test()
class LoopPullinTest(LoopTestBase):
    MAX_CYCLES = 3_000_000

    async def run_phase(self):
        self.raise_objection()
        await self.reset()
        sets = self.distinct_sets()
        chans = self.rng.sample(range(self.NC), 2)
        await self.port.write_coefs(lp.recommended_sets(loop, sets))
        runs = []
        for chan, offset in zip(chans, (400.0, -400.0)):
            await self.port.write_channel(chan, lp.channel_params(loop, sets=sets))
            ch = self.sky_channel(chan, cn0=40, doppler=DOPPLER + offset, carr_hz=DOPPLER,
                                  chip_doppler=DOPPLER, seed=7 + chan)
            runs.append((ch, LockSource(bit_sync_from=SYNC)))
        await self.release()
        await self.closed_loop(runs, EPOCHS)
        self.final()
        for (ch, _src), offset in zip(runs, (400.0, -400.0)):
            be = ch.branch_errors(EPOCHS - 300)
            rms = float(np.sqrt(np.mean(be ** 2)))
            tau = float(np.abs(ch.code_errors(EPOCHS - 300)).max())
            fe = float(np.mean(ch.freq_errors(EPOCHS - 300)))
            prof = [r[2]["trace"]["profile"] for r in self.sb.results if r[0]["chan"] == ch.chan]
            self.logger.info(f"channel {ch.chan} from {offset:+.0f} Hz: lock points "
                             f"{sorted(ch.branches(EPOCHS - 300))}, phase {rms:.4f} cycle rms, "
                             f"code {tau:.4f} chip, carrier {fe:+.2f} Hz, first tracking epoch "
                             f"{prof.index('track') if 'track' in prof else None}")
            assert len(ch.branches(EPOCHS - 300)) == 1 and rms < 0.05, \
                f"channel {ch.chan} ({offset:+.0f} Hz) not locked at the end"
            assert tau < 0.05 and abs(fe) < 1.0
            assert prof[-1] == "long", f"channel {ch.chan} ends in profile {prof[-1]}"
        self.drop_objection()
