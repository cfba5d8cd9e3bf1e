"""acg_sched loop gate: a loop_closed channel does not start epoch e+2 before the update computed
from epoch e is stored, and proceeds late only when its slack before overwrite falls below the
urgency threshold, that is once NeedLate = (R - UrgentSamples) / L groups are written past its
read index (architecture, "Timing contract", loop updates; doc/units/sched.rst, "Loop gate" and
"Urgency").

Four channels of one lane, all started a little behind the writer, epochs of EPOCH_GROUPS lane
groups:
  prompt  loop_closed, each update (target e + 2) stored a short time after epoch e closes;
  slow    loop_closed, each update stored long after epoch e closes, when the writer is already
          past boundary B_{e+2}, so the grant at B_{e+2} must wait for it;
  none    loop_closed, only stale updates (target e + 5, which the gate ignores): every boundary
          from B_2 on is granted late, once NeedLate groups are written past its read index;
  open    open loop, never gated.
Checks: a boundary grant of a gated channel at B_j (j >= 2) is offered only after the update
for target j was stored (prompt, slow); the slow channel really waited at least once; every
boundary grant of none from B_2 on was offered with at least NeedLate groups available and
within LATE_GRANT_CYCLES of that point; after STOP, READBACK's late-update count is 0 for
prompt, slow and open and equals none's boundary grants from B_2 on; no overrun, no lane-model
error, one slot in flight per channel, and every grant against the reference model.
"""

import cocotb
import pyuvm

from env.lane.lane_cfg import CHAN_IDLE, CMD_READ, CMD_STOP
from sched_test_base import SchedTestBase, legal_cfg

PROMPT, SLOW, NONE, OPEN = range(4)
LATE_GRANT_CYCLES = 1200  # a slot of the other channels plus the decision latency, with margin
EPOCH_GROUPS = 256


@pyuvm.test()
class SchedLoopGateTest(SchedTestBase):
    MAX_CYCLES = 400_000
    SEED = 23

    async def run_phase(self):
        self.raise_objection()
        await self.reset()
        handset = self.cfg["num_bands"] == 2
        lane = self.cfg["lane_samples"]
        self.late_limit = self.unit["need_late"] * lane
        # Writer: 2 samples per cycle (handset) or 1 (wearable), a quarter of the lane's rate.
        period = 4 if handset else 8
        samples_per_cycle = 8 / period
        self.epoch = EPOCH_GROUPS * lane
        epoch_cycles = int(self.epoch / samples_per_cycle)
        await self.setup_bands([3 * self.window] * self.nb, [period] * self.nb, [4] * self.nb)
        for k in range(4):
            self.epoch_len[k] = self.epoch
        await self.load_lane_model(gap_cycles=1)
        self.delays = {PROMPT: (20, epoch_cycles // 4),
                       SLOW: (epoch_cycles + epoch_cycles // 2, 2 * epoch_cycles)}
        self.base = {}
        for k in range(4):
            start = self.wr_idx(0) - 512 - 64 * k
            cfg = legal_cfg(loop_closed=int(k != OPEN))
            item = await self.start_channel(k, start, cfg=cfg)
            assert item.answer == "done", f"START of local channel {k}: {item.answer}"
            self.base[k] = start
        self.queue = []          # (due cycle, local channel, target epoch)
        self.stored = {}         # (local channel, target) -> cycle the update was stored
        self.closes = {k: 0 for k in range(4)}
        cocotb.start_soon(self.schedule_updates())
        cocotb.start_soon(self.drive_updates())
        # Long enough for several late boundaries of the channel without updates.
        run = int(self.late_limit / samples_per_cycle) + 8 * epoch_cycles
        await self.cycles(run)
        mon = self.env.monitor
        assert not mon.overruns, f"{len(mon.overruns)} overrun events"
        counts = {}
        for k in range(4):
            item = await self.command(CMD_STOP, self.chan(k))
            assert item.answer == "done", f"STOP of local channel {k}: {item.answer}"
            await self.cycles(600)
            assert self.state(k) == CHAN_IDLE, f"local channel {k} in state {self.state(k)}"
            item = await self.command(CMD_READ, self.chan(k))
            counts[k] = item.readback["late_count"]
        self.check_gated(PROMPT)
        waited = self.check_gated(SLOW)
        assert waited, "the slow channel never had to wait for its update"
        late = self.check_late(NONE)
        assert late >= 2, f"only {late} late boundary grants of the channel without updates"
        want = {PROMPT: 0, SLOW: 0, NONE: late, OPEN: 0}
        for k in range(4):
            assert counts[k] == want[k], f"local channel {k}: late-update count {counts[k]}, " \
                f"want {want[k]}"
        opened = [g for g in mon.grants if g["chan"] == self.chan(OPEN)]
        assert len(opened) > 20, f"the open-loop channel had only {len(opened)} grants"
        self.logger.info(f"{len(mon.grants)} grants; late-update counts {counts}")
        self.check_common()
        self.drop_objection()

    # ---- Loop updates ------------------------------------------------------------------------
    async def schedule_updates(self):
        """For every epoch a channel closes (epoch e), queue its update for target e + 2 (prompt,
        slow) or a stale one for target e + 5 (none)."""
        mon = self.env.monitor
        seen = 0
        while True:
            await self.cycles(16)
            for d in mon.dones[seen:]:
                k = d["chan"] // self.cfg["num_lanes"]
                if not d["epoch_closed"] or k == OPEN:
                    continue
                closed = self.closes[k]
                self.closes[k] += 1
                if k == NONE:
                    self.queue.append((d["cycle"] + 50, k, closed + 5))
                else:
                    lo, hi = self.delays[k]
                    self.queue.append((d["cycle"] + self.rng.randrange(lo, hi), k, closed + 2))
            seen = len(mon.dones)

    async def drive_updates(self):
        """One update per cycle at most, each a one-cycle pulse of loop_upd_valid_i."""
        while True:
            due = [u for u in self.queue if u[0] <= self.now()]
            if not due:
                await self.cycles(4)
                continue
            u = min(due)
            self.queue.remove(u)
            _, k, target = u
            await self.loop_update(k, target)
            self.stored[(k, target)] = self.updates[-1][0]

    # ---- Checks ------------------------------------------------------------------------------
    def boundary_grants(self, k):
        """(epoch j, grant) of the grants of local channel k that open an epoch j >= 2."""
        out = []
        for g in self.env.monitor.grants:
            if g["chan"] != self.chan(k) or g["first"]:
                continue
            since = g["start_idx"] - self.base[k]
            if since > 0 and since % self.epoch == 0 and since // self.epoch >= 2:
                out.append((since // self.epoch, g))
        return out

    def check_gated(self, k) -> bool:
        """Every boundary grant at B_j waited for the update of target j; returns whether the
        gate held a grant back at least once (the epoch after B_j and two groups written before
        the update was stored)."""
        grants = self.boundary_grants(k)
        assert len(grants) >= 3, f"local channel {k}: only {len(grants)} boundary grants"
        waited = False
        lane = self.cfg["lane_samples"]
        for j, g in grants:
            stored = self.stored.get((k, j))
            assert stored is not None and g["offer"] > stored, \
                f"local channel {k}: boundary B_{j} granted at cycle {g['offer']}, update for " \
                f"target {j} stored at {stored}"
            # Held back: the epoch and its margin were written before the update came.
            if self.wr_at(self.chan_band[k], stored) - g["start_idx"] >= self.epoch + 2 * lane:
                waited = True
        return waited

    def check_late(self, k) -> int:
        """Every boundary grant from B_2 on came late, as late as the rule says and no later
        than LATE_GRANT_CYCLES after it; returns their number."""
        grants = self.boundary_grants(k)
        for j, g in grants:
            avail = g["wr"][self.chan_band[k]] - g["start_idx"]
            assert avail >= self.late_limit, \
                f"local channel {k}: B_{j} granted with {avail} samples available, a late grant " \
                f"needs at least {self.late_limit}"
            crossed = self.first_cycle_beyond(self.chan_band[k],
                                              g["start_idx"] + self.late_limit - 1)
            assert g["offer"] - crossed <= LATE_GRANT_CYCLES, \
                f"local channel {k}: B_{j} granted {g['offer'] - crossed} cycles after its slack " \
                f"fell below one slot"
        return len(grants)

    def wr_at(self, band, cycle):
        value = 0
        for c, v in self.env.monitor.wr[band]:
            if c > cycle:
                break
            value = v
        return value

    def first_cycle_beyond(self, band, idx):
        for c, v in self.env.monitor.wr[band]:
            if v > idx:
                return c
        raise AssertionError(f"band {band}: the writer never passed {idx}")
