"""acg_lane: loop updates of an earlier run of a channel are dropped by the channel state RAM
(channel state RAM page, "Run generation"; architecture page, "Run generation").

Channel X is started three times (run generations 1, 2, 3) while channel Y runs through all
three of X's runs; every update carries a generation and the channel state RAM stores it only
when that generation is the channel's current one and no START of the channel completes in the
same cycle. The test sends, for each epoch e of X (once the slot opening e + 1 has been
loaded, as the loop engine's update arrives): an update of the current run for boundary
e + 2; the same followed by an update of another generation for the same boundary with other
words (an update of an earlier run must not overwrite the current run's entry); an update of
another generation alone (it must not apply: the words in force stay, no shadow_loop flag);
or nothing. Y takes current updates throughout. Around each restart of X a loop update for
boundary 2 is held valid in every cycle from before the START command until after it completes:
at the first restart with the generation of the run being replaced (stored while that run is
current, dropped in the START's cycle and after it, and not applied in the new run, whose
START clears the loop shadow), at the second with the new run's generation (dropped before and
in the START's cycle, stored after it, and applied at the new run's boundary 2 unless a later
update of that run for boundary 2 replaces it).

Checks: loop_upd_stored_o in the cycle of every update (1 exactly for an update of the current
generation outside a START's cycle); every epoch of every run of X and of Y equal to the
reference model with only the current-generation updates of that run (LaneScoreboard, per
run: the epochs of the run's generation, the slots between its START and the next); every
update taken before the slot load that opens its target epoch (else the stimulus is late); each
case seen, and at least one epoch of every run of X flagged shadow_loop.
"""

from __future__ import annotations

import cocotb
import pyuvm
from cocotb.triggers import FallingEdge, Lock, ReadOnly

from env.lane.lane_cfg import RAM_START, SBUF_WORD_SAMPLES
from env.lane.lane_channel import LaneChannel
from env.lane.lane_scoreboard import LaneScoreboard
from test_lane_loop_update import LaneLoopUpdateTest

RATE_LO = 0x3000_0000
RATE_HI = 0x6000_0000
RUNS = 3
SLOTS_PER_SCRIPT = 16
EPOCHS_PER_RUN = 5
HOLD_BEFORE = 4
HOLD_AFTER = 4
KINDS_X = ("current", "stale_after", "stale_only", "none")


class RunView:
    """The monitor's transfers of one run of a channel: its slots (grants, slot ends, loads)
    from cycle t0 up to t1, its epochs by generation; other channels' transfers unchanged."""

    def __init__(self, mon, chan: int, gen: int, t0: int, t1: int | None):
        def mine(cycle, c):
            return c != chan or (cycle >= t0 and (t1 is None or cycle < t1))
        self.grants = [g for g in mon.grants if mine(g["cycle"], g["chan"])]
        self.dones = [d for d in mon.dones if mine(d["cycle"], d["chan"])]
        self.loads = [(cy, c) for cy, c in mon.loads if mine(cy, c)]
        self.epochs = [e for e in mon.epochs if e["chan"] != chan or e["gen"] == gen]


@pyuvm.test()
class LaneStaleUpdateTest(LaneLoopUpdateTest):
    """The epoch tap and the slot-load count of LaneLoopUpdateTest; its own traffic."""

    SEED = 4711

    def words(self) -> dict:
        return {"code_rate": self.rng.randrange(RATE_LO, RATE_HI),
                "carr_rate": self.rng.randrange(-(1 << 28), 1 << 28) & 0xFFFF_FFFF}

    def other_gen(self, gen: int) -> int:
        """A generation other than gen: an earlier run's most often, else any other value."""
        earlier = [g for g in range(1, gen)]
        if earlier and self.rng.random() < 0.7:
            return self.rng.choice(earlier)
        return self.rng.choice([g for g in range(16) if g != gen])

    # ---- Loop-update port -----------------------------------------------------------------
    async def send_gen_update(self, chan, gen, target, words) -> tuple[int, int]:
        """One loop_upd_t for one cycle (ready is always 1); returns (cycle, stored)."""
        dut = self.dut
        async with self.upd_lock:
            dut.loop_upd_i.value = self.types.loop_upd.pack(
                {"chan": chan, "gen": gen, "target_epoch": target, **words})
            dut.loop_upd_valid_i.value = 1
            await ReadOnly()
            assert int(dut.loop_upd_ready_o.value) == 1, "loop_upd_ready_o low"
            stored = int(dut.loop_upd_stored.value)
            cycle = self.now()
            await FallingEdge(dut.clk)
            dut.loop_upd_valid_i.value = 0
        self.sent.append((chan, gen, target, cycle))
        return cycle, stored

    async def hold_update(self, chan, gen, target, words, stop) -> list:
        """The update valid in every cycle until stop() is true and HOLD_AFTER cycles more;
        returns per cycle (stored, a RAM command handshake in that cycle)."""
        dut = self.dut
        out = []
        async with self.upd_lock:
            dut.loop_upd_i.value = self.types.loop_upd.pack(
                {"chan": chan, "gen": gen, "target_epoch": target, **words})
            dut.loop_upd_valid_i.value = 1
            self.holding = True
            after = None
            while after is None or after > 0:
                await ReadOnly()
                fire = int(dut.ram_cmd_valid_i.value) and int(dut.ram_cmd_ready_o.value)
                out.append((int(dut.loop_upd_stored.value), bool(fire), self.now()))
                await FallingEdge(dut.clk)
                if after is not None:
                    after -= 1
                elif stop():
                    after = HOLD_AFTER
            dut.loop_upd_valid_i.value = 0
        return out

    # ---- Epochs ---------------------------------------------------------------------------
    def on_epoch(self, ep):
        ch = self.current.get(ep["chan"])
        if ch is None or ep["gen"] != ch.gen or ep["flags"]["overrun"]:
            return
        if ch.chan == self.x and ch.gen > 1:
            # Every case in turn, so that each occurs in every run.
            kind = KINDS_X[self.turn % len(KINDS_X)]
            self.turn += 1
        else:
            kind = self.rng.choice(("current", "current", "none"))
        self.pending.append((ch, self.loads_of(ch.chan), ep["epoch_idx"], kind))

    async def updater(self):
        while True:
            await FallingEdge(self.dut.clk)
            ready = [p for p in self.pending if self.loads_of(p[0].chan) > p[1]]
            for item in ready:
                self.pending.remove(item)
                ch, _seen, e, kind = item
                if ch is not self.current.get(ch.chan):
                    continue            # the run ended before its update was due
                if ch.chan == self.x and ch.gen > 1:
                    self.kinds[kind] += 1
                target = e + 2
                if kind in ("current", "stale_after"):
                    words = self.words()
                    ch.loop_updates.append((target, words))
                    cycle, stored = await self.send_gen_update(ch.chan, ch.gen, target, words)
                    assert stored == 1, f"channel {ch.chan} generation {ch.gen}: the update " \
                        f"for boundary {target} of the current run was not stored (cycle {cycle})"
                    ch.due.append((target, cycle))
                if kind in ("stale_after", "stale_only"):
                    gen = self.other_gen(ch.gen)
                    cycle, stored = await self.send_gen_update(ch.chan, gen, target, self.words())
                    assert stored == 0, f"channel {ch.chan} (generation {ch.gen}): an update " \
                        f"of generation {gen} for boundary {target} was stored (cycle {cycle})"
                    ch.due.append((target, cycle))
                    self.dropped += 1

    # ---- Runs -----------------------------------------------------------------------------
    def new_run(self, k: int, start_idx: int) -> LaneChannel:
        ch = self.random_channel(k, start_idx, band=0, code_len=(60, 120), periods=(2, 4))
        ch.shadow["code_rate"] = self.rng.randrange(RATE_LO, RATE_HI)
        ch.min_epochs = 4
        ch.due = []
        return ch

    async def start_run(self, ch: LaneChannel, held=None) -> list:
        """START of ch (its generation from the driver) and the scheduler arm; with held =
        (gen, target, words) that update is held valid around the START's handshake."""
        dut = self.dut
        samples = []
        await FallingEdge(dut.clk)
        if held is None:
            await self.ram.send(RAM_START, ch.chan, ch.cfg, ch.start, ch.shadow)
        else:
            done = {"flag": False}
            gen, target, words = held
            self.holding = False
            holder = cocotb.start_soon(self.hold_update(ch.chan, gen, target, words,
                                                        lambda: done["flag"]))
            while not self.holding:
                await FallingEdge(dut.clk)
            for _ in range(HOLD_BEFORE):
                await FallingEdge(dut.clk)
            await self.ram.send(RAM_START, ch.chan, ch.cfg, ch.start, ch.shadow)
            done["flag"] = True
            samples = await holder
        ch.gen = self.ram.gen[ch.chan]
        ch.t0 = int(dut.ram_cmd_cycle_o.value)
        dut.arm_chan_i.value = ch.chan
        dut.arm_band_i.value = 0
        dut.arm_idx_i.value = ch.start["start_idx"]
        dut.arm_valid_i.value = 1
        await FallingEdge(dut.clk)
        dut.arm_valid_i.value = 0
        self.current[ch.chan] = ch
        return samples

    def check_held(self, samples: list, start_cycle: int, new_gen_held: bool) -> None:
        """stored per cycle around a START: the handshake cycle is the START's."""
        fires = [cy for _s, fire, cy in samples if fire]
        assert fires == [start_cycle], \
            f"held update: RAM command handshakes in cycles {fires}, the START in {start_cycle}"
        for stored, _fire, cycle in samples:
            if cycle < start_cycle:
                want = 0 if new_gen_held else 1
                when = "before the START completed"
            elif cycle == start_cycle:
                want, when = 0, "in the START's cycle"
            else:
                want = 1 if new_gen_held else 0
                when = "after the START"
            held = "the new run's" if new_gen_held else "the replaced run's"
            assert stored == want, f"an update of {held} generation held {when} (cycle " \
                f"{cycle}): loop_upd_stored_o {stored}, {want} expected"
        before = sum(1 for _s, _f, cy in samples if cy < start_cycle)
        after = sum(1 for _s, _f, cy in samples if cy > start_cycle)
        assert before >= 1 and after >= 1, f"held update: {before} cycles before the START, " \
            f"{after} after"

    async def play(self, ch: LaneChannel) -> None:
        """Scripts of slots alternating X and Y until X's run has EPOCHS_PER_RUN epochs."""
        for _ in range(12):
            have = sum(1 for e in self.monitor.epochs
                       if e["chan"] == ch.chan and e["gen"] == ch.gen)
            if have >= EPOCHS_PER_RUN:
                return
            # The test scheduler keeps its script position: each load holds the whole script
            # so far and the scheduler goes on after the entries it has played.
            self.script += [(c, 64) for _ in range(SLOTS_PER_SCRIPT) for c in (self.x, self.y)]
            # Inputs change after a falling edge (wait_done ends on a timer).
            await FallingEdge(self.dut.clk)
            await self.run_script(self.script)
            await self.wait_done(1_000_000)
        raise AssertionError(f"channel {ch.chan} generation {ch.gen}: only {have} epochs")

    async def run_phase(self):
        self.raise_objection()
        await self.reset()
        self.upd_lock = Lock()
        self.current = {}
        self.pending = []
        self.sent = []
        self.dropped = 0
        self.kinds = dict.fromkeys(KINDS_X, 0)
        self.turn = 0
        self.script = []
        await self.load_stimulus()
        self.set_profiles({p: self.random_profile() for p in range(self.cfg["num_profiles"])})
        # Writers moving at the lane's rate for two channels, 4,096 samples ahead of the first
        # start: every start lies behind the writer and within the buffer.
        first = 2048
        period = -(-SBUF_WORD_SAMPLES * 2 // self.L)
        await self.setup_writers([first + 4096] * self.nb, [period] * self.nb)
        self.x, self.y = self.chan(0), self.chan(1)
        y = self.new_run(1, first + 64)
        await self.start_run(y)
        runs_x = []
        cocotb.start_soon(self.updater())
        for r in range(RUNS):
            start = first if r == 0 else (self.wr_idx() - 2048) // 64 * 64
            ch = self.new_run(0, start)
            held = None
            if r == 1:
                held = (runs_x[-1].gen, 2, self.words())
            elif r == 2:
                held = ((runs_x[-1].gen + 1) % 16, 2, self.words())
            if runs_x:
                runs_x[-1].t1 = int(self.dut.cycle_o.value)
            samples = await self.start_run(ch, held)
            if held is not None:
                self.check_held(samples, ch.t0, new_gen_held=(r == 2))
                if r == 2:
                    # Stored after the START: it is the new run's update for boundary 2.
                    ch.loop_updates.append((2, held[2]))
                    ch.due.append((2, samples[-1][2]))
            runs_x.append(ch)
            await self.play(ch)
        runs_x[-1].t1 = None
        self.check_runs(runs_x, y)
        self.drop_objection()

    def check_runs(self, runs_x: list, y: LaneChannel) -> None:
        mon = self.monitor
        sb = LaneScoreboard(self.cfg, self.samples, self.profiles)
        total = 0
        for ch in runs_x:
            view = RunView(mon, ch.chan, ch.gen, ch.t0, ch.t1)
            opens = sb.boundary_loads(ch, view)
            for target, cycle in ch.due:
                if target < len(opens):
                    assert cycle < opens[target], \
                        f"stimulus: channel {ch.chan} generation {ch.gen}: an update for " \
                        f"boundary {target} taken in cycle {cycle}, at or after the slot load " \
                        f"that opens it (cycle {opens[target]})"
            n = sb.check_channel(ch, view)
            flagged = sum(1 for e in view.epochs
                          if e["chan"] == ch.chan and e["flags"]["shadow_loop"])
            self.logger.info(f"channel {ch.chan} generation {ch.gen}: {n} epochs bit-exact, "
                             f"{flagged} with shadow_loop, {len(ch.loop_updates)} current "
                             f"updates")
            assert flagged >= 1, f"channel {ch.chan} generation {ch.gen}: no epoch took a " \
                "loop update"
            total += n
        total += sb.check_channel(y, mon)
        assert len(mon.dones) == len(mon.grants), \
            f"{len(mon.grants)} grants, {len(mon.dones)} slot ends"
        self.logger.info(f"X cases {self.kinds}, {self.dropped} updates of another generation "
                         f"dropped, {total} epochs bit-exact")
        assert all(self.kinds.values()), f"a case did not occur: {self.kinds}"
