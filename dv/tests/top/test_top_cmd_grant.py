"""acg_top: READ, STOP and START of a running channel placed, through the register bus, at the
cycles of that channel's grant check (registers page, "Channel commands": CHAN_CMD_STATUS busy
from the write until the command has taken effect; scheduler page, "Channel commands": READ
always accepted, STOP answered in the next cycle or at the slot end, START of a starting or
running channel refused, no command waiting for the grant check).

The stream of TopAcqTestBase (GPS L1 C/A satellites with 126-chip codes on port 0, epochs of
504 band samples: whole lane groups in both configurations) at the tracking tests' clocks, no
acquisition job. Three channels of lane 0 track open loop on host-set words: the target,
started LAG epochs behind the writer, so that its slots follow each other (one epoch each) and
each slot end is followed by its next grant check after a fixed number of cycles (measured: the
most frequent), and two channels at the writer that take one slot per epoch. A passive probe of
lane 0's slot ports (TopGrantProbe) gives every grant offer and slot end, a probe of the
command arbiters (TopCmdProbe) the cycle each command reaches the scheduler and its answer.

For each operation the host writes CHAN_CMD aimed so that the command's check cycle (the cycle
after it reaches the scheduler) falls at each offset from SWEEP_FIRST to SWEEP_LAST cycles from
the target's grant offer that follows a slot end (the slot ends predicted from the last ones,
the write's latency measured before and followed as it goes, the bias of the last misses taken
off the aim); the offset reached is measured
from the target's last slot end before the check, and offsets not yet reached are aimed at
again, up to TRIES times each on average. Checked per command: the answer by the page's rule
(READ done, READBACK state running, next read index that of the target's last slot end before
the answer or its start, late-update count 0; STOP done, the target idle, no grant of it after
the answer and no slot end without a grant; START refused, the target still running); the
scheduler's answer within command_bound (the scheduler page's bound on CmdCheck, the channel
RAM's read and the registered answer; three slots more for a STOP) and CHAN_CMD_STATUS busy
clear within that bound plus the write's and two reads' latency. At the end: every offset swept
for each operation; every epoch record of every run of the three channels equal to the model's,
with the records of every epoch the lane closed (the slot ends with epoch_closed) present; the
two channels at the writer closed epochs after the last command and read ChanRunning."""

from __future__ import annotations

import collections
import statistics

import numpy as np
import pyuvm
from cocotb.triggers import Timer

from acg_model import acq as macq

from env.regs import regmap as rm
from env.regs.reg_access_error import RegAccessError
from env.top.top_acq_base import TopAcqTestBase
from env.top.top_cmd_probe import TopCmdProbe, command_bound
from env.top.top_grant_probe import TopGrantProbe

CHAN_IDLE = 0
CHAN_RUNNING = 2
LAG = 16                 # epochs between the target's start and the writer
SWEEP_FIRST = -8         # offsets of the check cycle from the predicted grant offer
SWEEP_LAST = 4
TRIES = 4                # attempts per offset, on average
LEAD = 12                # core cycles of slack before a write is issued
OPS = {rm.CHAN_OP_READ: "READ", rm.CHAN_OP_STOP: "STOP", rm.CHAN_OP_START: "START"}


@pyuvm.test()
class TopCmdGrantTest(TopAcqTestBase):
    CLOSED = False
    CODE_LEN = 126
    SEED = 83
    BLOCK_SAMPLES = 24_000
    WATCHDOG_CYCLES = 40_000_000

    def build_phase(self):
        super().build_phase()
        self.probe = TopCmdProbe("probe", self)
        self.grants = TopGrantProbe("grants", self)

    def cycle(self) -> int:
        return self.probe.cycle()

    async def run_body(self):
        nl = self.cfg["num_lanes"]
        self.target = 0
        self.others = (nl, 2 * nl)
        self.idle_chan = 5 * nl
        self.POOL = (self.target, *self.others)
        groups = self.epoch_samples // self.cfg["lane_samples"] + 1
        self.bound = {op: command_bound(op, groups) for op in OPS}
        await self.set_up_acq(macq.HoTemplate(epoch_periods=1, loop_closed=0), irq=False)
        await self.set_pool(())
        # No job runs: the map ring's poll would only share the register bus.
        self.map_host.polling = False
        await self.start_stream()
        await self.wait_written(LAG * self.epoch_samples + 2048)
        self.runs = []                 # (chan, gen, track, start cycle, stop answer cycle)
        for k, chan in enumerate(self.others):
            await self.start_run(chan, k + 1, behind=self.epoch_samples // 2)
        self.d_write = await self.write_latency()
        self.write_lats = [self.d_write]
        self.d_read = await self.read_latency()
        self.report(f"cmd grant: CHAN_CMD write reaches the scheduler {self.d_write} core "
                    f"cycles after it is issued, a register read takes {self.d_read}")
        self.trials = []
        want = range(SWEEP_FIRST, SWEEP_LAST + 1)
        for op in OPS:
            for attempt in range(TRIES * len(want)):
                hit = {t["rel"] for t in self.trials if t["op"] == op}
                missing = [rel for rel in want if rel not in hit]
                if not missing:
                    break
                await self.trial(op, missing[attempt % len(missing)])
        self.check_sweep()
        await self.finish()

    # ---- Channels -----------------------------------------------------------------------
    async def start_run(self, chan: int, k: int, behind: int) -> None:
        track = await self.stage_host_start(chan, k, behind, loop_closed=0)
        t0 = self.cycle()
        await self.host.command(chan, rm.CHAN_OP_START)
        gen = (self.host.gen.get(chan, 0) + 1) % 16
        self.host.gen[chan] = gen
        n_epochs = min((len(self.band_i) - track.start["start_idx"]) // self.epoch_samples + 2,
                       LAG + 24) if chan == self.target else \
            (len(self.band_i) - track.start["start_idx"]) // self.epoch_samples + 2
        self.model_track(track, self.band_i, self.band_q, self.engine, n_epochs)
        self.run_sb.expect(chan, gen, track.records, 0)
        self.runs.append([chan, gen, track, t0, None])

    async def stop_run(self, chan: int) -> None:
        await self.host.command(chan, rm.CHAN_OP_STOP)
        self.runs[self.run_index(chan)][4] = self.cycle()
        await self.wait_idle(chan)

    def run_index(self, chan: int) -> int:
        return max(i for i, r in enumerate(self.runs) if r[0] == chan)

    async def wait_idle(self, chan: int) -> None:
        for _ in range(200):
            if await self.host.chan_state(chan) == CHAN_IDLE:
                return
            await Timer(self.bound[rm.CHAN_OP_STOP] * self.tb_cfg.core_ps // 20, "ps")
        raise AssertionError(f"channel {chan} not idle after its STOP")

    # ---- Latencies ------------------------------------------------------------------------
    async def write_latency(self) -> int:
        """Core cycles from issuing a CHAN_CMD write to the command's transfer to the
        scheduler (READs of an idle channel, which wait for nothing)."""
        lats = []
        for _ in range(5):
            t0 = self.cycle()
            await self.env.regs.write(rm.CHAN_CMD, rm.chan_cmd(self.idle_chan, rm.CHAN_OP_READ))
            await self.env.regs.poll(rm.CHAN_CMD_STATUS, rm.CMD_ST_BUSY, 0, timeout_ns=20_000,
                                     interval_ns=20)
            ev = self.probe.commands(self.idle_chan, t0)
            assert ev, "a READ of the idle channel not seen at the scheduler"
            lats.append(ev[-1].cycle - t0)
        return int(statistics.median(lats))

    async def read_latency(self) -> int:
        lats = []
        for _ in range(4):
            t0 = self.cycle()
            await self.env.regs.read(rm.CHAN_CMD_STATUS)
            lats.append(self.cycle() - t0)
        return max(lats)

    # ---- One trial -------------------------------------------------------------------------
    async def ensure_lagging(self) -> None:
        """The target running at least LAG / 4 epochs behind the writer with four slot ends of
        this run seen; restarted otherwise."""
        if self.runs and any(r[0] == self.target and r[4] is None for r in self.runs):
            run = self.runs[self.run_index(self.target)]
            ends = self.grants.ends(self.target, run[3])
            wr = await self.env.regs.read48(rm.band_reg(0, rm.WR_IDX_LO))
            if len(ends) >= 4 and wr - ends[-1].next_idx > LAG * self.epoch_samples // 4:
                return
            await self.stop_run(self.target)
        await self.start_run(self.target, 0, behind=LAG * self.epoch_samples)
        run = self.runs[self.run_index(self.target)]
        for _ in range(400):
            if len(self.grants.of(self.target, run[3])) >= 5:
                return
            await Timer(8 * self.tb_cfg.core_ps, "ps")
        raise AssertionError("the restarted target took fewer than five slots")

    def grant_after_end(self) -> int:
        """Cycles from a slot end of the target to the offer of its next grant: the most
        frequent value over the runs so far (another channel's slot end or grant now and then
        delays one)."""
        lats = []
        for chan, _gen, _track, t0, stop in self.runs:
            if chan != self.target:
                continue
            offers = [g.offer for g in self.grants.of(chan, t0)]
            for d in self.grants.ends(chan, t0):
                nxt = [o for o in offers if o > d.cycle]
                if nxt and (stop is None or nxt[0] < stop):
                    lats.append(nxt[0] - d.cycle)
        lat, count = collections.Counter(lats).most_common(1)[0]
        assert 2 * count > len(lats), f"the target's grant does not follow its slot end by a " \
            f"fixed number of cycles: {lats}"
        return lat

    async def trial(self, op: int, rel: int) -> None:
        """One command aimed at offset rel from the grant offer that follows a slot end of the
        target; the offset reached is measured from the slot end before the check."""
        await self.ensure_lagging()
        if op == rm.CHAN_OP_START:
            await self.stage_host_start(self.target, 0, LAG * self.epoch_samples, loop_closed=0)
        # The write must not queue behind the epoch ring's poll on the register bus.
        await self.ring_host.detach()
        run = self.runs[self.run_index(self.target)]
        ends = [d.cycle for d in self.grants.ends(self.target, run[3])]
        # The lane's slots vary by a few cycles (its reads of the band buffer wait now and then):
        # the next slot ends are predicted from the mean of the last intervals.
        period = (ends[-1] - ends[-4]) / 3
        lat = self.grant_after_end()
        now = self.cycle()
        m = 1
        while ends[-1] + m * period + lat + rel - 1 - self.d_write < now + LEAD:
            m += 1
        issue = int(round(ends[-1] + m * period + lat + rel - 1 - self.d_write - self.aim_bias()))
        await Timer(max(1, issue - self.cycle()) * self.tb_cfg.core_ps, "ps")
        t0 = self.cycle()
        await self.env.regs.write(rm.CHAN_CMD, rm.chan_cmd(self.target, op))
        limit = self.d_write + self.bound[op] + 2 * self.d_read + 16
        try:
            status = await self.env.regs.poll(rm.CHAN_CMD_STATUS, rm.CMD_ST_BUSY, 0,
                                              timeout_ns=limit * self.tb_cfg.core_ps / 1000,
                                              interval_ns=20)
        except RegAccessError as err:
            ev = [e for e in self.probe.commands(self.target, t0) if e.op == op]
            raise AssertionError(
                f"{OPS[op]} of the target aimed at {rel:+d} cycles from the grant offer after a "
                f"slot end: CHAN_CMD_STATUS busy {limit} core cycles after the write (at the "
                f"scheduler in cycle {ev[0].cycle if ev else None}, answer "
                f"{ev[0].answer if ev else None}): {err}") from err
        cleared = self.cycle() - t0
        self.ring_host.polling = True
        ev = [e for e in self.probe.commands(self.target, t0) if e.op == op]
        assert ev, f"{OPS[op]} of the target not seen at the scheduler"
        ev = ev[0]
        # The write's latency drifts with the phase of the bus clock: follow it.
        self.write_lats.append(ev.cycle - t0)
        self.d_write = int(statistics.median(self.write_lats[-5:]))
        for _ in range(100):
            if ev.answer is not None:
                break
            await Timer(self.tb_cfg.core_ps, "ps")
        check = ev.cycle + 1
        before = [d.cycle for d in self.grants.ends(self.target, run[3]) if d.cycle < check]
        offset = check - (before[-1] + lat)
        head = f"{OPS[op]} of the target checked in cycle {check} ({offset:+d} from the grant " \
            f"offer {lat} cycles after its slot end in cycle {before[-1]})"
        assert ev.answer is not None, f"{head}: no answer at the scheduler"
        wait = ev.answer_cycle - check
        assert wait <= self.bound[op], \
            f"{head}: answered {wait} cycles after its check, bound {self.bound[op]}"
        self.report(f"cmd grant: {head}: {ev.answer} after {wait} cycles, CHAN_CMD_STATUS "
                    f"{status:#x} {cleared} cycles after the write")
        await self.check_answer(op, status, ev, head)
        self.trials.append({"op": op, "rel": offset, "wait": wait, "check": check,
                            "answer": ev.answer_cycle, "aim": rel})

    def aim_bias(self) -> int:
        """Median of the last misses (offset reached minus offset aimed at) within a few cycles:
        the prediction's bias, taken off the next aim (a miss by a whole slot is a slot of
        another channel in between, no bias)."""
        misses = [t["rel"] - t["aim"] for t in self.trials if abs(t["rel"] - t["aim"]) <= 6]
        return int(round(statistics.median(misses[-5:]))) if misses else 0

    async def check_answer(self, op: int, status: int, ev, head: str) -> None:
        if op == rm.CHAN_OP_READ:
            assert status & rm.CMD_ST_DONE and not status & rm.CMD_ST_REFUSED, \
                f"{head}: CHAN_CMD_STATUS {status:#x}"
            state = await self.env.regs.read(rm.readback(0))
            nxt = await self.env.regs.read(rm.readback(2)) | \
                (await self.env.regs.read(rm.readback(3)) & 0xFFFF) << 32
            late = await self.env.regs.read(rm.readback(9))
            assert state & 7 == CHAN_RUNNING, f"{head}: READBACK state {state}"
            run = self.runs[self.run_index(self.target)]
            before = [d.next_idx for d in self.grants.ends(self.target, run[3])
                      if d.cycle < ev.cycle]
            during = [d.next_idx for d in self.grants.ends(self.target, ev.cycle)
                      if d.cycle <= ev.answer_cycle]
            want = set(before[-1:] or [run[2].start["start_idx"]]) | set(during)
            assert nxt in want, f"{head}: READBACK next index {nxt}, the target's {sorted(want)}"
            assert late == 0, f"{head}: READBACK late-update count {late}"
        elif op == rm.CHAN_OP_START:
            assert status & rm.CMD_ST_REFUSED, f"{head}: CHAN_CMD_STATUS {status:#x}"
            state = await self.host.chan_state(self.target)
            assert state == CHAN_RUNNING, f"{head}: state {state} after the refused START"
        else:
            assert status & rm.CMD_ST_DONE and not status & rm.CMD_ST_REFUSED, \
                f"{head}: CHAN_CMD_STATUS {status:#x}"
            run = self.runs[self.run_index(self.target)]
            run[4] = ev.answer_cycle
            await self.wait_idle(self.target)
            await Timer(self.bound[rm.CHAN_OP_STOP] * self.tb_cfg.core_ps, "ps")
            late = self.grants.of(self.target, ev.answer_cycle + 1)
            assert not late, f"{head}: grant of the target offered in cycle {late[0].offer}, " \
                f"after the STOP's answer in cycle {ev.answer_cycle}"
            grants = self.grants.of(self.target, run[3])
            ends = self.grants.ends(self.target, run[3])
            assert len(grants) == len(ends), \
                f"{head}: {len(grants)} grants and {len(ends)} slot ends of the run"

    # ---- End of the run --------------------------------------------------------------------
    def check_sweep(self) -> None:
        want = set(range(SWEEP_FIRST, SWEEP_LAST + 1))
        for op, name in OPS.items():
            counted = [t for t in self.trials if t["op"] == op]
            rels = {t["rel"] for t in counted}
            waits = [t["wait"] for t in counted]
            self.report(f"cmd grant: {name}: {len(counted)} trials at offsets {sorted(rels)} "
                        f"from the grant offer after a slot end, answered {min(waits or [0])} .. "
                        f"{max(waits or [0])} cycles after the check")
            assert want <= rels, f"{name}: offsets {sorted(want - rels)} not swept"

    async def finish(self) -> None:
        last = max(t["answer"] for t in self.trials)
        epoch_cycles = self.epoch_samples * self.tb_cfg.rf_ps[0] // self.tb_cfg.core_ps
        await Timer(3 * epoch_cycles * self.tb_cfg.core_ps, "ps")
        for chan in self.others:
            ends = [d for d in self.grants.ends(chan) if d.epoch_closed]
            assert ends and ends[-1].cycle > last, \
                f"channel {chan}: no epoch closed after the last command (cycle {last})"
            assert await self.host.chan_state(chan) == CHAN_RUNNING, f"channel {chan} stopped"
        # Every epoch the lane closed has its record, equal to the model's.
        cut = self.cycle()
        for chan, gen, _track, t0, stop in self.runs:
            closed = [d for d in self.grants.ends(chan, t0) if d.epoch_closed and d.cycle < cut
                      and (stop is None or d.cycle < stop)]
            self.run_sb.required[(chan, gen)] = len(closed)
        for _ in range(24):
            if self.run_sb.complete():
                break
            await Timer(epoch_cycles * self.tb_cfg.core_ps // 4, "ps")
        await self.ring_host.poll_once()
        self.run_sb.final_check()
        counts = {chan: sum(self.run_sb.count(c, g) for c, g, *_ in self.runs if c == chan)
                  for chan in self.POOL}
        self.report(f"cmd grant: records per channel {counts}, {len(self.runs)} runs, all "
                    f"equal to the model's")
        assert np.all([counts[c] > 0 for c in self.POOL])
