"""acg_loop: loop-parameter writes that take effect at a defined epoch boundary, and an
integration-time change switched together with the lane's shadow commit, in closed loop.

Channel A tracks with 1 ms epochs; the host writes, with timing "at the next host commit", the
profile group that selects sets designed for 20 ms epochs, and then commits the lane's shadow
with 20 code periods per epoch (the words in force): the first epoch of 20 ms is the one that
switches the parameters, so loop and lane change together and the channel stays locked.
Channel B writes the aiding group with timing "at epoch E" for an E a few epochs ahead, another
WRITE with an E already passed (applied at the next epoch), and READ_PENDING while pending. The
scoreboard checks every record and update bit-exact against the model (which switches at the
epochs the page names), LOOP_SWITCHES counts the switches, and LOOP_RB0 shows the pending mark
and timing. Checks besides: channel A locked on one Costas point through the change.
"""

import numpy as np
import pyuvm

from acg_model import loop
from env.loop import loop_profiles as lp
from env.loop.loop_channel import LockSource, hz_word
from loop_test_base import LoopTestBase

EPOCHS_1MS = 900
EPOCHS_20MS = 150


@pyuvm.test()
class LoopSwitchTest(LoopTestBase):
    MAX_CYCLES = 3_000_000

    async def run_phase(self):
        self.raise_objection()
        await self.reset()
        port = self.port
        chan_a, chan_b = self.rng.sample(range(self.NC), 2)
        sets_1ms = self.distinct_sets()
        n = self.engine.loop_sets
        free = [s for s in range(n) if s not in sets_1ms]
        s20 = free[0] if free else sets_1ms[0]
        defs = lp.recommended_sets(loop, sets_1ms)
        defs[s20] = lp.one_set(loop, bp=10.0, third=True, t=20e-3, ns=4092 * 20, bc=0.5)
        await port.write_coefs(defs)
        prm_a = lp.channel_params(loop, sets=sets_1ms)
        prm_b = lp.channel_params(loop, sets=sets_1ms)
        await port.write_channel(chan_a, prm_a)
        await port.write_channel(chan_b, prm_b)
        ch_a = self.sky_channel(chan_a, cn0=45, doppler=2600.0, carr_hz=2500.0, seed=41,
                                chip_doppler=2500.0)
        ch_b = self.sky_channel(chan_b, cn0=45, doppler=2500.0, carr_hz=2500.0, seed=42,
                                tau0=0.1)
        runs = [(ch_a, LockSource()), (ch_b, LockSource())]
        await self.release()
        await self.closed_loop(runs, EPOCHS_1MS - 20)
        # Channel B: aiding at epoch E (ahead), READ_PENDING while pending.
        e_b = ch_b.epoch
        await port.write_channel(chan_b, dict(prm_b, carr_aid=hz_word(5.0)), (2,),
                                 loop.TIMING_EPOCH, e_b + 6)
        await port.command(loop.cmd_word(loop.CMD_READ_PENDING, chan_b))
        for off in loop.STAGING:
            await port.checked(off, False)
        rb = await port.read_state(chan_b)
        assert (rb[0] >> 8) & 1 and (rb[0] >> 9) & 3 == loop.TIMING_EPOCH, f"RB0 {rb[0]:#x}"
        # Channel A: the 20 ms sets at the next host commit, then the commit itself.
        await port.write_channel(chan_a, dict(prm_a, set_track=s20, set_long=s20), (1,),
                                 loop.TIMING_COMMIT)
        await self.closed_loop(runs, 10)
        code_w, carr_w = ch_a.in_force(ch_a.epoch)
        ch_a.host_commit(ch_a.epoch, code_w, carr_w, epoch_periods=20)
        runs[0][1].periods = 20                  # the symbol ends of 20 ms epochs
        # Channel B: an E already passed applies at the next epoch.
        await port.write_channel(chan_b, dict(prm_b, carr_aid=0), (2,), loop.TIMING_EPOCH,
                                 ch_b.epoch - 3)
        await self.closed_loop(runs, EPOCHS_20MS)
        self.final()
        await port.checked(loop.REG_LOOP_SWITCHES, False)
        switched = [r for r in self.sb.results if r[2]["trace"].get("switched")]
        self.logger.info(f"switches at (channel, epoch): "
                         f"{[(r[0]['chan'], r[0]['epoch_idx']) for r in switched]}")
        assert len(switched) == 3
        start_20 = next(k for k, t in enumerate(ch_a.truth) if t["n"] > 40000)
        assert len(ch_a.branches(start_20 - 100)) == 1, \
            f"channel A slipped across the change: {sorted(ch_a.branches(start_20 - 100))}"
        be = ch_a.branch_errors(start_20 + 50)
        assert float(np.sqrt(np.mean(be ** 2))) < 0.05
        self.drop_objection()
