"""acg_lane: loop updates through the loop shadow at epoch boundaries (the timing contract).

Four channels interleaved in slots. After a channel's epoch e has left the lane and the slot
that opens its epoch e+1 has been loaded (as the loop engine's update arrives in the system,
some tens of cycles after the epoch), the test writes on loop_upd_i, for a random choice per
epoch: the loop update for boundary e+2 (random code and carrier words); nothing (the words in
force stay); a stale update for boundary e+1, which has already passed (it must never be
applied, at that boundary or a later one); or the update for e+2 together with a host SHADOW
commit, which then applies at the same boundary (the host wins: only shadow_host). Every epoch
is checked against the model with the updates and commits at the boundaries the contract
gives (shadow_loop on the epochs that took a loop update); every case must occur.
"""

import cocotb
import pyuvm
from cocotb.triggers import FallingEdge, Lock, ReadOnly

from env.lane.lane_scoreboard import LaneScoreboard
from epoch_tap import EpochTap
from lane_test_base import LaneTestBase

CHANNELS = 4
RATE_LO = 0x3000_0000
RATE_HI = 0x6000_0000


@pyuvm.test()
class LaneLoopUpdateTest(LaneTestBase):
    EARLY = False       # write each update as soon as its epoch leaves the lane

    def build_phase(self):
        super().build_phase()
        self.tap = EpochTap("tap", self)
        self.tap.handler = self.on_epoch

    def connect_phase(self):
        self.monitor.epoch_ap.connect(self.tap.analysis_export)

    def loads_of(self, chan) -> int:
        return sum(1 for _cycle, c in self.monitor.loads if c == chan)

    async def send_update(self, chan, target, words):
        """One loop_upd_t on loop_upd_i, held until loop_upd_ready_o."""
        dut = self.dut
        async with self.upd_lock:
            dut.loop_upd_i.value = self.types.loop_upd.pack(
                {"chan": chan, "gen": self.ram.gen.get(chan, 0), "target_epoch": target,
                 **words})
            dut.loop_upd_valid_i.value = 1
            for _ in range(2000):
                await ReadOnly()
                ready = int(dut.loop_upd_ready_o.value)
                await FallingEdge(dut.clk)
                if ready:
                    break
            else:
                raise AssertionError("loop update not taken within 2,000 cycles")
            dut.loop_upd_valid_i.value = 0

    def on_epoch(self, ep):
        ch = self.by_chan.get(ep["chan"])
        if ch is None or ep["flags"]["overrun"]:
            return
        if self.EARLY:
            kind = self.rng.choices(["update", "none"], [6, 1])[0]
            self.pending.append((ch, -1, ep["epoch_idx"], kind))
        else:
            kind = self.rng.choices(["update", "none", "stale", "host"], [6, 1, 1, 1])[0]
            self.pending.append((ch, self.loads_of(ch.chan), ep["epoch_idx"], kind))

    async def updater(self):
        """Acts on each epoch once the slot opening the next epoch has been loaded."""
        rng = self.rng
        while True:
            await FallingEdge(self.dut.clk)
            ready = [p for p in self.pending if self.loads_of(p[0].chan) > p[1]]
            for item in ready:
                self.pending.remove(item)
                ch, _seen, e, kind = item
                words = {"code_rate": rng.randrange(RATE_LO, RATE_HI),
                         "carr_rate": rng.randrange(-(1 << 28), 1 << 28) & 0xFFFF_FFFF}
                self.kinds[kind] += 1
                if kind in ("update", "host"):
                    ch.loop_updates.append((e + 2, words))
                    await self.send_update(ch.chan, e + 2, words)
                    self.sent_at[(ch.chan, e + 2)] = self.now()
                elif kind == "stale":
                    await self.send_update(ch.chan, e + 1, words)
                if kind == "host":
                    await self.commit(ch, dict(self.random_shadow(),
                                               code_rate=rng.randrange(RATE_LO, RATE_HI)))

    async def run_phase(self):
        self.raise_objection()
        await self.reset()
        self.upd_lock = Lock()
        await self.load_stimulus()
        self.set_profiles({p: self.random_profile() for p in range(self.cfg["num_profiles"])})
        samples = 24_000    # per channel: at least six epochs of at most 3,200 samples
        await self.setup_writers_for(2000, 2600 + samples, 2600 + samples, channels=CHANNELS)
        self.by_chan = {}
        self.pending = []
        self.kinds = {"update": 0, "none": 0, "stale": 0, "host": 0}
        self.sent_at = {}         # (channel, target epoch) -> cycle the update was taken
        for k in range(CHANNELS):
            ch = self.random_channel(k, 2000 + 150 * k, band=k % self.nb, code_len=(100, 200),
                                     periods=(2, 4))
            ch.shadow["code_rate"] = self.rng.randrange(RATE_LO, RATE_HI)
            ch.min_epochs = 6
            self.by_chan[ch.chan] = ch
            await self.start_channel(ch)
        cocotb.start_soon(self.updater())
        slots = samples // (64 * self.L)
        await self.run_script([(self.channels[i % CHANNELS].chan, 64)
                               for i in range(CHANNELS * slots)])
        await self.wait_done(1_000_000)
        self.check()
        flags = {"shadow_loop": 0, "shadow_host": 0}
        for e in self.monitor.epochs:
            for name in flags:
                flags[name] += int(e["flags"][name])
        self.logger.info(f"actions per epoch {self.kinds}; epochs flagged {flags}")
        # Updates for boundary t+1 written while the one for boundary t was still waiting (sent
        # before the slot load that opens epoch t).
        sb = LaneScoreboard(self.cfg, self.samples, self.profiles)
        overlaps = 0
        for ch in self.channels:
            opens = sb.boundary_loads(ch, self.monitor)
            for (chan, t), cycle in self.sent_at.items():
                if chan == ch.chan and (chan, t - 1) in self.sent_at and t - 1 < len(opens) \
                        and cycle < opens[t - 1]:
                    overlaps += 1
        self.logger.info(f"{overlaps} updates written while the previous one was waiting")
        if self.EARLY:
            assert overlaps > 0, "no update was written while the previous one was waiting"
        if not self.EARLY:
            assert all(self.kinds.values()), f"a case did not occur: {self.kinds}"
            assert flags["shadow_host"] > 0, f"flags {flags}"
        assert flags["shadow_loop"] > 0, f"flags {flags}"
        self.drop_objection()
