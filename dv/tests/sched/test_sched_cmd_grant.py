"""acg_sched: channel commands checked while their own channel is in the grant check
(doc/units/sched.rst, "Channel commands": READ always accepted, STOP always accepted and
answered in the next cycle or at the slot end, START refused unless the channel is stopped,
no command waiting for the grant check, a command and a grant check of the same channel;
"Selection and grant pipeline": W, R, A, G, the grant register loaded after G).

The target channel (local 0) is started far behind its writer, so that it is ready again as
soon as each slot has ended: its next grant check follows each slot end, and its first grant
check follows its START, by a fixed number of cycles (measured first: the cycles from a slot
end, or from a START's answer, to the offer of the channel's next grant). Three more channels
run at the writer on the same band and lane, every channel in the handover pool. For READ,
STOP, START and HANDOVER (the acquisition handover's START, "the START above in every
respect"), the command's check cycle is swept one cycle at a time from the earliest the host
port allows after the anchor (the slot end for a running channel, the START's answer for a
starting one) to four cycles after the grant register would be loaded, so that each command is
checked before, in every cycle of, and after its channel's grant check, and in the key pipeline
before it.

Checks per command: exactly one answer by the page's rule (READ done with one readback of the
state and next read index the reference model gives the channel between the check and the
answer, the late-update count 0 and the channel RAM model's context; STOP done, the channel
idle, no grant of it offered after the answer, as many slot ends as grants; START and HANDOVER
refused, the channel still starting or running); the answer within the bound the page gives
(below). Per run: every other channel's slot ends follow each other within its epoch plus that
bound (the lane goes on), and the sweep covered the grant check (every offset from seven cycles
before the predicted offer to four after). Every grant, state and event against the reference
model.

Bound of a command's wait, from the page: it leaves CmdCheck within 4 M + 6 cycles, M the
channels in flight in its first cycle: at most four (the slot the lane runs, the one it holds,
the grant register's, and one whose slot end has just arrived, in flight until the next
cycle). A READ then takes the channel RAM handshake (the model has no back-pressure here) and
its readback (two cycles after the handshake); the answer is registered, one cycle later. A
STOP that meets a slot in flight is answered at that slot's end, and the slot may stand in the
grant register behind the slot the lane runs and the one it holds ("Grant register and lane
prefetch"): three slots.
"""

import collections

import pyuvm
from cocotb.triggers import FallingEdge

from env.lane.lane_cfg import CHAN_IDLE, CHAN_RUNNING, CHAN_STARTING, CMD_READ, CMD_START, \
    CMD_STOP
from env.sched.sched_cmd_item import SchedCmdItem
from env.sched.sched_cmd_seq import SchedCmdSeq
from sched_test_base import SchedTestBase, legal_cfg

TARGET = 0
OTHERS = (1, 2, 3)
TARGET_GROUPS = 64           # epoch of the target in lane groups (one slot per epoch)
OTHER_GROUPS = 96            # epochs of the other channels
# The writers run at D = 1 and five core cycles per port sample, the sample period the unit
# assumes before its first measurement: one word every 40 cycles.
WORD_CYCLES = 40
# Waits of a command in cycles (see the bound above).
IN_FLIGHT_MAX = 4
CHECK_MAX = 4 * IN_FLIGHT_MAX + 6
RAM_READ = 1 + 2
ANSWER = 1
SWEEP_BEFORE = 7             # offsets covered before the predicted grant offer ...
SWEEP_AFTER = 4              # ... and after it
CMD_HANDOVER = 5             # ChanCmdHandover, the acquisition handover's START
OPS = {CMD_READ: "READ", CMD_STOP: "STOP", CMD_START: "START", CMD_HANDOVER: "HANDOVER"}


@pyuvm.test()
class SchedCmdGrantTest(SchedTestBase):
    MAX_CYCLES = 1_500_000
    SEED = 41

    async def run_phase(self):
        self.raise_objection()
        await self.reset()
        lane = self.cfg["lane_samples"]
        self.lag = self.window // 2
        await self.setup_bands([3 * self.window] * self.nb, [WORD_CYCLES] * self.nb,
                               [1] * self.nb)
        self.epoch_len[TARGET] = TARGET_GROUPS * lane
        for k in OTHERS:
            self.epoch_len[k] = OTHER_GROUPS * lane
        await self.load_lane_model(gap_cycles=0)
        # Every channel in the handover pool: a HANDOVER is then refused only by its state.
        self.dut.ho_pool_i.value = (1 << self.num_local) - 1
        # Longest slot: one epoch (slots are cut at the boundaries), one group per cycle.
        self.slot_max = max(TARGET_GROUPS, OTHER_GROUPS) + 2
        self.bound = {CMD_READ: CHECK_MAX + RAM_READ + ANSWER,
                      CMD_START: CHECK_MAX + ANSWER,
                      CMD_HANDOVER: CHECK_MAX + ANSWER,
                      CMD_STOP: CHECK_MAX + 3 * self.slot_max + 2 * ANSWER}
        # The other channels start half an epoch behind their writer: after one short slot each
        # they wait for their epochs' samples and take one slot per epoch.
        for k in OTHERS:
            item = await self.start_channel(k, self.wr_idx(0) - OTHER_GROUPS * lane // 2)
            assert item.answer == "done", f"START of local {k}: {item.answer}"
        await self.cycles(4 * self.slot_max)
        self.trials = []
        self.reads = []
        lat_start = await self.calibrate_start()
        lat_run = await self.calibrate_run()
        self.logger.info(f"grant offer {lat_start} cycles after a START's answer, {lat_run} "
                         f"cycles after a slot end")
        for op in OPS:
            for rel in range(self.first_offset(lat_run) - lat_run, SWEEP_AFTER + 1):
                await self.running_trial(op, lat_run + rel, lat_run)
        for op in OPS:
            for rel in range(self.first_offset(lat_start) - lat_start, SWEEP_AFTER + 1):
                await self.starting_trial(op, lat_start + rel, lat_start)
        # Long enough for every other channel to close one more epoch.
        await self.cycles(OTHER_GROUPS * lane * WORD_CYCLES // 8 + self.bound[CMD_STOP])
        self.check_coverage()
        model = self.check_common()
        for item, head in self.reads:
            self.check_readback(item, head, model)
        self.check_lane_goes_on()
        self.drop_objection()

    # ---- Placement ---------------------------------------------------------------------------
    def first_offset(self, lat: int) -> int:
        """The earliest check offset from the anchor the host port reaches (MIN_LEAD), and no
        later than the sweep's first offset before the grant."""
        return min(MIN_LEAD, lat - SWEEP_BEFORE)

    async def send(self, op: int, k: int, settle: int = 4, **fields) -> SchedCmdItem:
        item = SchedCmdItem("cmd", op, self.chan(k), answer_cycles=8 * self.bound[op],
                            settle_cycles=settle, **fields)
        await SchedCmdSeq("seq", [item]).start(self.env.seqr)
        self.items.append(item)
        return item

    async def command_at(self, check: int, op: int) -> SchedCmdItem:
        """The command on the target, placed so that its check cycle is `check` (or the
        earliest cycle the port allows); returns the answered item."""
        while self.now() < check - ISSUE_LEAD:
            await FallingEdge(self.dut.clk)
        fields = {}
        if op in (CMD_START, CMD_HANDOVER):
            fields = {"cfg": legal_cfg(), "start": {"start_idx": self.wr_idx(0) - self.lag},
                      "shadow": {"code_rate": 0x4000_0000, "carr_rate": 0, "profile": 0,
                                 "tap_spacing": 0}}
        return await self.send(op, TARGET, settle=0, **fields)

    async def start_target(self, settle: int = 4) -> SchedCmdItem:
        self.chan_band[TARGET] = 0
        item = await self.start_channel_item(settle)
        assert item.answer == "done", f"START of the target: {item.answer}"
        return item

    async def start_channel_item(self, settle: int) -> SchedCmdItem:
        item = await self.send(CMD_START, TARGET, settle, cfg=legal_cfg(),
                               start={"start_idx": self.wr_idx(0) - self.lag},
                               shadow={"code_rate": 0x4000_0000, "carr_rate": 0, "profile": 0,
                                       "tap_spacing": 0})
        if item.answer == "done":
            self.starts.append((item.answer_cycle, TARGET, item.start["start_idx"]))
        return item

    async def stop_target(self) -> None:
        item = await self.send(CMD_STOP, TARGET)
        assert item.answer == "done", f"STOP of the target: {item.answer}"
        for _ in range(self.bound[CMD_STOP]):
            if self.state(TARGET) == CHAN_IDLE:
                return
            await FallingEdge(self.dut.clk)
        raise AssertionError(f"target not idle after its STOP (state {self.state(TARGET)})")

    def target_dones(self) -> list:
        return [d for d in self.env.monitor.dones if d["chan"] == self.chan(TARGET)]

    def target_grants(self) -> list:
        return [g for g in self.env.monitor.grants if g["chan"] == self.chan(TARGET)]

    async def next_slot_end(self) -> int:
        """Cycle of the target's next slot end (waits for it)."""
        n = len(self.target_dones())
        for _ in range(8 * self.slot_max):
            if len(self.target_dones()) > n:
                return self.target_dones()[n]["cycle"]
            await FallingEdge(self.dut.clk)
        raise AssertionError(f"no slot end of the target within {8 * self.slot_max} cycles "
                             f"(state {self.state(TARGET)})")

    async def lagging(self) -> None:
        """The target running behind its writer by more than a quarter of the window (every
        slot end followed at once by its next grant check); restarted otherwise."""
        dones = self.target_dones()
        state = self.state(TARGET)
        lag = self.wr_idx(0) - dones[-1]["next_idx"] if dones else 0
        if state == CHAN_RUNNING and len(dones) >= 2 and lag > self.window // 4:
            return
        if state != CHAN_IDLE:
            await self.stop_target()
        await self.start_target()
        await self.next_slot_end()

    # ---- Calibration -------------------------------------------------------------------------
    async def calibrate_start(self) -> int:
        lats = []
        for n in range(4):
            if n:
                await self.stop_target()
            item = await self.start_target()
            for _ in range(8 * self.slot_max):
                grants = [g for g in self.target_grants() if g["offer"] > item.answer_cycle]
                if grants:
                    break
                await FallingEdge(self.dut.clk)
            else:
                raise AssertionError("no first grant of the target after its START")
            lats.append(grants[0]["offer"] - item.answer_cycle)
        return self.fixed_latency(lats, "a START's answer")

    def fixed_latency(self, lats: list, anchor: str) -> int:
        lat, count = collections.Counter(lats).most_common(1)[0]
        # Another channel's slot end or grant now and then delays the target's grant.
        assert 2 * count > len(lats), f"the target's grant does not follow {anchor} by a " \
            f"fixed number of cycles: {lats}"
        return lat

    async def calibrate_run(self) -> int:
        lats = []
        for _ in range(8):
            end = await self.next_slot_end()
            grants = []
            for _ in range(4 * self.slot_max):
                grants = [g for g in self.target_grants() if g["offer"] > end]
                if grants:
                    break
                await FallingEdge(self.dut.clk)
            assert grants, f"no grant of the target after its slot end in cycle {end}"
            lats.append(grants[0]["offer"] - end)
        return self.fixed_latency(lats, "its slot end")

    # ---- Trials ------------------------------------------------------------------------------
    async def running_trial(self, op: int, offset: int, lat: int) -> None:
        await self.lagging()
        end = await self.next_slot_end()
        item = await self.command_at(end + offset, op)
        self.finish_trial("running", op, item, end, lat)
        await self.check_answer(item, op, "running")

    async def starting_trial(self, op: int, offset: int, lat: int) -> None:
        if self.state(TARGET) != CHAN_IDLE:
            await self.stop_target()
        start = await self.start_target(settle=0)
        item = await self.command_at(start.answer_cycle + offset, op)
        self.finish_trial("starting", op, item, start.answer_cycle, lat)
        await self.check_answer(item, op, "starting")

    def finish_trial(self, kind: str, op: int, item: SchedCmdItem, anchor: int, lat: int):
        check = item.taken_cycle + 1
        self.trials.append({"kind": kind, "op": op, "rel": check - (anchor + lat),
                            "wait": item.answer_cycle - check, "check": check,
                            "answer": item.answer_cycle})

    async def check_answer(self, item: SchedCmdItem, op: int, kind: str) -> None:
        check = item.taken_cycle + 1
        head = f"{OPS[op]} of the {kind} target checked in cycle {check}"
        wait = item.answer_cycle - check
        assert wait <= self.bound[op], \
            f"{head}: answered {wait} cycles later, bound {self.bound[op]}"
        if op == CMD_READ:
            assert item.answer == "done", f"{head}: {item.answer}"
            # Checked at the end: a grant is recorded when the lane takes it.
            self.reads.append((item, head))
            assert self.state(TARGET) in (CHAN_STARTING, CHAN_RUNNING), \
                f"{head}: state {self.state(TARGET)} after the READ"
        elif op in (CMD_START, CMD_HANDOVER):
            assert item.answer == "refused", f"{head}: {item.answer}"
            assert self.state(TARGET) in (CHAN_STARTING, CHAN_RUNNING), \
                f"{head}: state {self.state(TARGET)} after the refused {OPS[op]}"
        else:
            assert item.answer == "done", f"{head}: {item.answer}"
            await self.cycles(2 * self.slot_max)
            assert self.state(TARGET) == CHAN_IDLE, f"{head}: state {self.state(TARGET)}"
            late = [g for g in self.target_grants() if g["offer"] > item.answer_cycle]
            assert not late, f"{head}: grant offered after the answer: {late[:1]}"
            grants, dones = self.target_grants(), self.target_dones()
            assert len(grants) == len(dones), \
                f"{head}: {len(grants)} grants and {len(dones)} slot ends of the target"

    def check_readback(self, item: SchedCmdItem, head: str, model) -> None:
        rb = item.readback
        c = model.chans[TARGET]
        window = range(item.taken_cycle + 1, item.answer_cycle + 1)
        states = {c.state.at(t) for t in window}
        idxs = {c.next_idx.at(t) for t in window}
        near = [(g["offer"], g["first"]) for g in self.target_grants()
                if abs(g["offer"] - item.taken_cycle) < 40]
        assert rb["state"] in states, f"{head}: readback state {rb['state']}, model {states} " \
            f"(answered in cycle {item.answer_cycle}; grant offers, first: {near})"
        assert rb["next_idx"] in idxs, \
            f"{head}: readback next_idx {rb['next_idx']}, model {sorted(idxs)}"
        assert rb["late_count"] == 0, f"{head}: late-update count {rb['late_count']}"
        chan = self.chan(TARGET)
        want = {"epoch_idx": 1000 + chan, "code_chip": chan, "code_frac": 0x1000_0000 + chan,
                "carr_phase": 0x2000_0000 + chan, "code_rate": 0x3000_0000 + chan,
                "carr_rate": 0x4000_0000 + chan}
        for name, value in want.items():
            assert rb["ctx"][name] == value, \
                f"{head}: readback ctx.{name} {rb['ctx'][name]:#x}, want {value:#x}"

    # ---- End of the run ----------------------------------------------------------------------
    def check_coverage(self) -> None:
        want = set(range(-SWEEP_BEFORE, SWEEP_AFTER + 1))
        for kind in ("running", "starting"):
            for op, name in OPS.items():
                trials = [t for t in self.trials if t["kind"] == kind and t["op"] == op]
                rels = {t["rel"] for t in trials}
                waits = [t["wait"] for t in trials]
                self.logger.info(f"{name} of a {kind} channel: check offsets from the "
                                 f"predicted grant offer {sorted(rels)}, answer waits "
                                 f"{min(waits)} .. {max(waits)} cycles")
                assert want <= rels, f"{name} of a {kind} channel: offsets " \
                    f"{sorted(want - rels)} around the grant not swept ({sorted(rels)})"

    def check_lane_goes_on(self) -> None:
        """Every other channel's slot ends follow each other within its epoch (at the writer's
        rate) plus a command's bound: the lane's other channels keep running."""
        epoch_cycles = OTHER_GROUPS * self.cfg["lane_samples"] * WORD_CYCLES // 8
        limit = epoch_cycles + self.bound[CMD_STOP] + 2 * self.slot_max
        first = self.trials[0]["check"]
        last = self.trials[-1]["answer"]
        for k in OTHERS:
            ends = [d["cycle"] for d in self.env.monitor.dones if d["chan"] == self.chan(k)]
            assert ends and ends[-1] > last, f"local {k}: no slot end after the last command"
            inside = [e for e in ends if e >= first - limit]
            gaps = [b - a for a, b in zip(inside, inside[1:])]
            worst = max(range(len(gaps)), key=lambda i: gaps[i]) if gaps else 0
            grants = [(g["offer"], g["start_idx"], g["max_groups"]) for g in
                      self.env.monitor.grants if g["chan"] == self.chan(k)
                      and inside[worst] - 100 <= g["offer"] <= inside[worst] + gaps[worst] + 100]
            assert gaps and max(gaps) <= limit, \
                f"local {k}: {max(gaps or [0])} cycles between two slot ends during the sweep " \
                f"(from cycle {inside[worst]}), bound {limit}; grants (offer, start, groups) " \
                f"then: {grants}"
            assert self.state(k) == CHAN_RUNNING, f"local {k}: state {self.state(k)}"


# The host port: a command offered at a falling edge is taken at the next rising edge and
# checked one cycle later; the driver offers at the falling edge after it is called.
ISSUE_LEAD = 2
MIN_LEAD = 4
