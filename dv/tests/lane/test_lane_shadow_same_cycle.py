"""acg_lane: host shadow commits landing just before, on and after the cycle the lane samples
the pending mark at an epoch boundary (the specification's rule).

A first pass runs four channels with no commit and records, from the passive probe of the
channel state RAM's slot load, the cycle R at which the lane reads each boundary's shadow
entry. The second pass repeats the run from reset and lands a SHADOW commit at R - 2, R - 1,
R, R + 1 and R + 2 of chosen boundaries and one commit before the first slot. These commits
keep the code rate (so both passes keep the same slot timing) and change the carrier rate,
profile and tap spacing; further commits late in the run also change the code rate. Per the
timing contract a commit landing before R applies at that boundary (flag shadow_host, the new
NCO words used from that epoch on), one landing at R or later applies at the following
boundary, and one before the first slot applies at the start. Every epoch of every channel is
checked bit-exact against the model given those epochs, and the test fails unless landings at
R - 1, R and R + 1 all actually occurred.
"""

import pyuvm

from env.lane.lane_scoreboard import LaneScoreboard
from lane_test_base import LaneTestBase

OFFSETS = (-2, -1, 0, 1, 2)


@pyuvm.test()
class LaneShadowSameCycleTest(LaneTestBase):

    async def one_pass(self, commits):
        await self.reset()
        self.monitor.clear()
        self.channels = []
        await self.load_stimulus()
        self.set_profiles(self.profile_set)
        await self.setup_writers_for(2000, 40_000, 2900 + len(self.script) // 4 * 64 * self.L,
                                     channels=4)
        for ch in self.chans:
            ch.commits = []
            await self.start_channel(ch)
        if commits and commits[0][1] is None:
            ch, _cycle, shadow = commits[0]
            await self.commit(ch, shadow)
            commits = commits[1:]
        await self.run_script(self.script)
        for ch, cycle, shadow in sorted(commits, key=lambda c: c[1]):
            await self.commit(ch, shadow, at_cycle=cycle)
        await self.wait_done(400_000)

    async def run_phase(self):
        self.raise_objection()
        self.profile_set = {p: self.random_profile() for p in range(self.cfg["num_profiles"])}
        self.chans = [self.random_channel(k, 2000 + 300 * k, band=k % self.nb,
                                          code_len=(100, 200), periods=(2, 3))
                      for k in range(4)]
        # Twelve boundaries per channel: with four samples per group, twice the samples per
        # channel as a margin for the slower code rates drawn.
        self.script = [(self.chans[i % 4].chan, 64)
                       for i in range(160 * 8 // self.L * (2 if self.L == 4 else 1))]
        await self.one_pass([])
        sb = LaneScoreboard(self.cfg, self.samples, self.profiles)
        opens = {ch.chan: sb.boundary_loads(ch, self.monitor) for ch in self.chans}
        for ch in self.chans:
            assert len(opens[ch.chan]) >= 12, f"channel {ch.chan}: {len(opens[ch.chan])} epochs"
        def same_rate(ch):
            return dict(self.random_shadow(), code_rate=ch.shadow["code_rate"])

        plan = [(self.chans[3], None, same_rate(self.chans[3]))]
        last = 0
        for n, d in enumerate(OFFSETS * 2):
            ch = self.chans[n % 4]
            boundary = 3 + 2 * (n // 4)
            r = opens[ch.chan][boundary]
            plan.append((ch, r + d, same_rate(ch)))
            last = max(last, r + d)
        for n in range(4):
            plan.append((self.chans[n], last + 400 + 97 * n, self.random_shadow()))
        await self.one_pass(plan)
        # The landings that actually happened, against the slot loads of this pass.
        seen = set()
        for ch in self.chans:
            loads = sb.boundary_loads(ch, self.monitor)
            for landed, _shadow in ch.commits:
                near = min(loads, key=lambda r: abs(r - landed))
                seen.add(landed - near)
        for d in (-1, 0, 1):
            assert d in seen, f"no commit landed at R{d:+d} (landings at {sorted(seen)})"
        self.check()
        hosts = sum(1 for e in self.monitor.epochs if e["flags"]["shadow_host"])
        assert hosts >= len(plan) - 2, f"only {hosts} epochs flagged shadow_host"
        self.logger.info(f"commit landings relative to the slot load: {sorted(seen)}")
        self.drop_objection()
