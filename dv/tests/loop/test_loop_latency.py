"""acg_loop: epoch close to NCO write-back with every channel closing its epoch together.

All 128 channels (handset) are tracking (programmed, one initialization epoch processed each);
then every channel closes an epoch in the same cycle: the lock unit's side queues the epochs of
all channels and offers them from one cycle on, as the lock unit holding its output would.
Record assembly takes one record every 4 + num_fingers / 2 cycles (its rate while the epoch
ring runs, 8 on the handset: as slow as the engine's intake of one epoch per 8 cycles); the
lanes take every update at once. The latency of a channel
is from the cycle its epoch closed (the common offer) to the cycle its update is taken by the
lane. The test prints the worst case and the distribution and asserts the requirement's target
of 1,500 core cycles per channel; every record and update is checked bit-exact against the
model as well. Three rounds. A subclass slows the record drain (REC_SPACING).
"""

import pyuvm

from acg_model import loop
from env.lane.lane_cfg import CODE_RATE_MAX
from loop_random import random_pair
from loop_test_base import LoopTestBase

TARGET_CYCLES = 1500
ROUNDS = 3


@pyuvm.test()
class LoopLatencyTest(LoopTestBase):
    MAX_CYCLES = 2_000_000
    FIGURE = "loop_latency"
    SLOW_SPACING = None           # cycles per record; None: record assembly's 4 + NF/2

    async def run_phase(self):
        self.raise_objection()
        self.REC_SPACING = self.SLOW_SPACING or 4 + self.NF // 2
        await self.reset()
        rng = self.rng
        sets = {s: ([random_pair(rng) for _ in range(loop.NUM_COEFS)], rng.randrange(4))
                for s in range(2)}
        prm = {c: self.base_params(set_pull=0, set_track=1, set_long=1, pilot=c % 2,
                                   band=c % self.cfg["num_bands"])
               for c in range(self.NC)}
        await self.program(sets, prm)
        worst_all = 0
        for rnd in range(ROUNDS + 1):
            self.log.update()
            first_upd = len(self.log.updates)
            for c in range(self.NC):
                ep = self.random_epoch(c, rnd, code_rate=rng.randrange(CODE_RATE_MAX),
                                       bits=rng.choice([16, 20, 24]), samples=4092)
                await self.push(ep, {"status": loop.LOCK_PESS | loop.LOCK_OPT,
                                     "sym_end": int(rng.random() < 0.05)})
            await self.release()
            t0 = int(self.dut.release_cycle_o.value)
            await self.drain(400_000)
            await self.release(False)
            ups = self.log.updates[first_upd:]
            assert len(ups) == self.NC, f"round {rnd}: {len(ups)} updates for {self.NC} channels"
            lat = sorted(u["cycle"] - t0 for u in ups)
            if rnd == 0:
                continue                  # the channels' initialization epochs
            worst = lat[-1]
            worst_all = max(worst_all, worst)
            self.logger.info(f"round {rnd}: epoch close to write-back, cycles: first {lat[0]}, "
                             f"median {lat[len(lat) // 2]}, worst {worst} over {len(lat)} "
                             f"channels, one record per {self.REC_SPACING} cycles "
                             f"(target {TARGET_CYCLES})")
        self.final()
        print(f"FIGURE {self.FIGURE} {worst_all} cycles target <={TARGET_CYCLES}")
        assert worst_all <= TARGET_CYCLES, \
            f"worst latency {worst_all} cycles exceeds the target of {TARGET_CYCLES}"
        self.drop_objection()
