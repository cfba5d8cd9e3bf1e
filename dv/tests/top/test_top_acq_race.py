"""acg_top: a handover racing a host release of its target channel, directed and at random.

The scenario of TopAcqTestBase (four GPS L1 C/A satellites with 255-chip codes on port 0,
closed-loop template), channels 0..3 in the pool. Every iteration runs one handover job on
samples already in the buffer; its target is the lowest idle pool channel c, the next one c2.
Around the job the host acts on c. The acquisition page ("Race with a host release") states
the outcome: whichever of the handover START and the host command the scheduler checks first
decides; a pool bit cleared before the check refuses the handover (the next candidate is
taken), a handover checked first owns the channel, a host STOP or pool clear after it applies
to the new owner; every accepted START increments the run generation and no update of an
earlier run reaches the new owner. The order the scheduler saw is read from a passive probe of
the lanes' command arbiters and the pool bits at the schedulers (TopCmdProbe).

Directed cases: the pool bit cleared before the job (c2 is taken); a host START of c before
the job (c2 is taken, c runs the host's configuration); the pool bit cleared after the
handover (c keeps its run); a host START of c after the handover (refused); a host STOP of c
right after the handover (c stops), then a new host START at once (a new generation while
the stopped run's loop updates may be in flight). Random cases (+race=random, after two
directed cases that measure the delays): three pool clears and three host STARTs, each issued
at a random offset within +-RACE_WINDOW core cycles of the predicted cycle of the handover
command (one offset drawn from each third of the window), in random order; both outcomes of
each kind must occur. Grant cases (+race=grant, after three directed cases that measure the
delays and the cycles from a host START to its channel's first grant offer): a host START of c
placed so that the handover START to c reaches the scheduler in the cycles around c's first
grant check (its check cycle GRANT_FIRST .. GRANT_LAST cycles from that offer, one offset per
job, every job on the same satellite and code phase so that its handover follows its
publication by the same number of cycles, the delay followed from job to job): the host START
is done, the handover START to c is refused within the scheduler's bound (command_bound: the
scheduler page's bound on a command's check and the answer) and c2 is taken; every offset
swept, the first grants seen by a passive probe of the lanes' slot ports (TopGrantProbe).

Checked every time: the job-done record against the model with the outcome the observed order
gives (pool, states and refusals), the answers of both commands, every epoch record of every
run of every channel against the model's records of that run with its generation (no record
of a new run with an old generation, no record of an old run after one of the new run), the
stopped runs stop. At the end, how many random iterations fell on each side of the race."""

from __future__ import annotations

import random
import statistics

import cocotb
import pyuvm
from cocotb.triggers import Timer

from acg_model import acq as macq

from env.regs import regmap as rm
from env.top.top_acq_base import CHAN_STARTING, TopAcqTestBase
from env.top.top_cmd_probe import OP_HANDOVER, OP_START, TopCmdProbe, command_bound
from env.top.top_grant_probe import TopGrantProbe
from env.top.top_track_base import PRNS
from env.top.track import Track

RACE_WINDOW = 40
RANDOM_PER_KIND = 3
# A stopped run's last loop updates target the boundaries two epochs after its last epochs: a
# new run of the channel shows whether one was applied by its fourth record (epoch 3).
RECORDS_PER_RUN = 4
CHAN_IDLE = 0
DIRECTED = ["pool_before", "start_before", "pool_after", "start_after", "stop_after"]
# The random run first measures the delays its window is centred on.
CALIBRATION = ["pool_after", "start_after"]
GRANT_CALIBRATION = ["pool_after", "start_after", "start_before"]
GRANT_FIRST = -5         # check cycle of the handover START from c's first grant offer
GRANT_LAST = 1
GRANT_TRIES = 2          # jobs per offset at most


@pyuvm.test()
class TopAcqRaceTest(TopAcqTestBase):
    SEED = 73
    EPOCHS = RECORDS_PER_RUN
    BLOCK_SAMPLES = 48_000
    WATCHDOG_CYCLES = 40_000_000

    def build_phase(self):
        super().build_phase()
        self.probe = TopCmdProbe("probe", self)
        self.grant_run = cocotb.plusargs.get("race", "directed") == "grant"
        if self.grant_run:
            self.grants = TopGrantProbe("grants", self)

    # ---- Host actions ----------------------------------------------------------------------
    def cycle(self) -> int:
        return self.probe.cycle()


    async def issue(self, chan: int, op: int) -> int:
        """Write CHAN_CMD without waiting for its answer; returns the cycle of the write."""
        at = self.cycle()
        await self.env.regs.write(rm.CHAN_CMD, rm.chan_cmd(chan, op))
        return at

    async def cmd_status(self) -> int:
        return await self.env.regs.poll(rm.CHAN_CMD_STATUS, rm.CMD_ST_BUSY, 0,
                                        timeout_ns=self.host.CMD_TIMEOUT_NS, interval_ns=20)

    async def clear_pool_bit(self, chan: int) -> int:
        at = self.cycle()
        await self.set_pool(self.pool - {chan})
        return at

    def host_run(self, track: Track) -> None:
        """A host START of track.chan was taken: its run's expected records."""
        gen = (self.host.gen.get(track.chan, 0) + 1) % 16
        self.host.gen[track.chan] = gen
        self.model_track(track, self.band_i, self.band_q, self.engine, RECORDS_PER_RUN + 8)
        self.run_sb.expect(track.chan, gen, track.records, RECORDS_PER_RUN)
        self.chan_states[track.chan] = CHAN_STARTING

    async def stop_runs(self, chans) -> None:
        """Host STOP of each channel, until idle; then the pool is whole again."""
        for chan in chans:
            await self.host.stop_channel(chan)
            self.stopped[(chan, self.host.gen[chan])] = self.run_sb.count(chan,
                                                                          self.host.gen[chan])
        for chan in chans:
            for _ in range(200):
                if await self.host.chan_state(chan) == CHAN_IDLE:
                    break
                await Timer(2, "us")
            else:
                raise AssertionError(f"channel {chan} not idle after STOP")
            self.chan_states.pop(chan, None)
        await self.set_pool(self.POOL)

    async def wait_runs(self, runs) -> None:
        """Until every (chan, gen) run has its records."""
        epoch_ps = self.epoch_samples * self.tb_cfg.rf_ps[0]
        for _ in range(60):
            if all(self.run_sb.count(c, g) >= RECORDS_PER_RUN for c, g in runs):
                return
            await Timer(epoch_ps // 4, "ps")
        raise AssertionError(f"runs {runs}: records "
                             f"{[self.run_sb.count(c, g) for c, g in runs]}, "
                             f"{RECORDS_PER_RUN} expected each ({self.run_sb.errors[:1]})")

    # ---- One job ----------------------------------------------------------------------------
    def job(self, k: int):
        prn = PRNS[0 if self.grant_run else k % len(self.sats)]
        return self.descriptor(prn, tag=0x40 + k, n0=self.n0), prn

    async def finish_job(self, desc, count: int, pool, states, refuse, note: str):
        """The job-done record against the model with this pool, these states and refusals;
        the handover run's expected records; returns the model's result."""
        model = self.predict(desc, macq.HandoverChannels(pool=set(pool), states=dict(states),
                                                         refuse=set(refuse)))
        got = (await self.wait_job_records(count))[count - 1]
        self.compare_job(got, model, note)
        assert model.status == macq.AcqStatus.HANDED_OVER, f"{note}: model {model.status.name}"
        ho = model.handover
        gen = (self.host.gen.get(ho.chan, 0) + 1) % 16
        self.chan_states[ho.chan] = CHAN_STARTING
        self.expect_run(ho, gen, RECORDS_PER_RUN + 8)
        return model

    def handover_events(self, since: int):
        return [e for e in self.probe.events if e.op == OP_HANDOVER and e.cycle >= since]

    async def answered(self, events_fn, limit_us: float = 200) -> None:
        waited = 0.0
        while any(e.answer is None for e in events_fn()):
            await Timer(1, "us")
            waited += 1
            assert waited < limit_us, "a command was not answered"

    # ---- Run -------------------------------------------------------------------------------
    async def run_body(self):
        self.rng = random.Random(self.SEED)
        self.stopped: dict = {}
        self.delays = {"ho": [], "host": [], "pool": [], "first": []}
        self.grant_hits = []
        sides = {"pool": {"refused": 0, "owned": 0}, "start": {"host": 0, "handover": 0}}
        await self.set_up_acq(macq.HoTemplate(epoch_periods=1, loop_closed=1))
        await self.start_stream()
        # Each job starts its dwells 512 samples before the writer's position minus a dwell.
        await self.wait_written(self.dwell_samples() + 600)
        count = 0
        random_run = cocotb.plusargs.get("race", "directed") == "random"
        offsets = []
        if random_run:
            cases = list(CALIBRATION)
            w3 = RACE_WINDOW // 3
            for kind in ("pool_race", "start_race"):
                for lo, hi in ((-RACE_WINDOW, -w3), (-w3, w3), (w3, RACE_WINDOW)):
                    offsets.append((kind, self.rng.randint(lo, hi)))
            self.rng.shuffle(offsets)
            cases += [kind for kind, _ in offsets]
        elif self.grant_run:
            cases = list(GRANT_CALIBRATION) + ["start_grant"] * (
                GRANT_TRIES * (GRANT_LAST - GRANT_FIRST + 1))
        else:
            cases = list(DIRECTED)
        offsets = [o for _, o in offsets]
        for k, case in enumerate(cases):
            if case == "start_grant" and self.grant_offsets_left() is None:
                break
            wr = await self.env.regs.read48(rm.band_reg(0, rm.WR_IDX_LO))
            self.n0 = (wr - self.dwell_samples() - 512) // 8 * 8
            if self.grant_run:
                # The same satellite at the same code phase in every job: the confirmation,
                # and with it the handover command, then follows the publication by the same
                # number of cycles (up to the crossings' phases).
                self.n0_base = getattr(self, "n0_base", self.n0)
                period = 4 * self.CODE_LEN
                self.n0 = self.n0_base + (self.n0 - self.n0_base) // period * period
            idle = [c for c in sorted(self.POOL) if c not in self.chan_states]
            c, c2 = idle[0], idle[1]
            desc, prn = self.job(k)
            note = f"{case} (tag {desc.tag:#x}, PRN {prn}, channel {c})"
            runs = []
            count += 1
            if case == "pool_before":
                await self.clear_pool_bit(c)
                t_pub = self.cycle()
                await self.acq_host.submit(desc)
                model = await self.finish_job(desc, count, self.pool, self.chan_states, (),
                                              note)
                assert model.handover.chan == c2, f"{note}: {model.handover.chan}"
                assert not self.probe.commands(c, t_pub, OP_HANDOVER), \
                    f"{note}: a handover command to channel {c} out of the pool"
            elif case == "start_before":
                track = await self.stage_host_start(c, k + 1)
                t0 = await self.issue(c, rm.CHAN_OP_START)
                status = await self.cmd_status()
                assert not status & rm.CMD_ST_REFUSED, f"{note}: host START refused"
                self.host_run(track)
                runs.append((c, self.host.gen[c]))
                host_ev = self.probe.commands(c, t0, OP_START)[0]
                self.delays["host"].append(host_ev.cycle - t0)
                await self.acq_host.submit(desc)
                model = await self.finish_job(desc, count, self.pool, self.chan_states, (),
                                              note)
                assert model.handover.chan == c2, f"{note}: {model.handover.chan}"
                if self.grant_run:
                    first = self.grants.of(c, host_ev.cycle)
                    assert first and first[0].first, f"{note}: no first grant of channel {c}"
                    self.delays["first"].append(first[0].offer - host_ev.cycle)
            elif case == "start_grant":
                model = await self.start_grant(c, c2, k, desc, count, note, runs)
            else:
                t_pub = self.cycle()
                if case.endswith("_race"):
                    track = await self.stage_host_start(c, k + 1) if case == "start_race" \
                        else None
                    t_pub = self.cycle()
                    await self.acq_host.submit(desc)
                    lat = statistics.median(self.delays["host" if track else "pool"])
                    target = statistics.median(self.delays["ho"])
                    offset = offsets.pop(0)
                    wait = max(0, int(target - lat + offset) - (self.cycle() - t_pub))
                    await Timer(wait * self.tb_cfg.core_ps, "ps")
                    if track is not None:
                        t0 = await self.issue(c, rm.CHAN_OP_START)
                        host_status = await self.cmd_status()
                    else:
                        t0 = await self.clear_pool_bit(c)
                else:
                    await self.acq_host.submit(desc)
                    track = None
                # The job-done record follows the last handover answer of the job.
                await self.wait_job_records(count)
                await self.answered(lambda: self.handover_events(t_pub))
                hos = self.handover_events(t_pub)
                assert hos, f"{note}: no handover command"
                first = hos[0]
                refuse = ()
                race_info = ""
                if case == "pool_race":
                    fall = self.probe.pool_fall(c, t0)
                    assert fall is not None, f"{note}: the pool bit never fell"
                    race_info = f"pool bit clear in cycle {fall}, handover command to " \
                        f"{first.chan} in cycle {first.cycle} answered {first.answer} in " \
                        f"{first.answer_cycle}"
                    if first.chan == c:
                        if fall <= first.cycle:
                            assert first.answer == "refused", \
                                f"{note}: pool bit clear in cycle {fall}, handover START taken " \
                                f"in cycle {first.cycle} and not refused"
                        if fall > first.answer_cycle:
                            assert first.answer == "done", \
                                f"{note}: pool bit clear in cycle {fall} after the handover's " \
                                f"answer in cycle {first.answer_cycle}, yet refused"
                        if first.answer == "refused":
                            refuse = (c,)
                        sides["pool"]["refused" if refuse else "owned"] += 1
                    else:
                        assert fall <= first.cycle, f"{note}: channel {c} skipped while its " \
                            f"pool bit was set (cleared in cycle {fall})"
                        sides["pool"]["refused"] += 1
                    pool = set(self.POOL) if first.chan == c else self.pool
                    model = await self.finish_job(desc, count, pool, self.chan_states, refuse,
                                                  note)
                elif case == "start_race":
                    host_ev = self.probe.commands(c, t0, OP_START)
                    assert host_ev, f"{note}: host START not seen"
                    host_first = first.chan != c or host_ev[0].cycle < first.cycle
                    race_info = f"host START in cycle {host_ev[0].cycle}, handover command to " \
                        f"{first.chan} in cycle {first.cycle}"
                    if host_first:
                        assert not host_status & rm.CMD_ST_REFUSED, \
                            f"{note}: host START taken first (cycle {host_ev[0].cycle}) refused"
                        if first.chan == c:
                            assert first.answer == "refused", \
                                f"{note}: handover START to channel {c} after the host START " \
                                f"not refused"
                            refuse = (c,)
                        self.host_run(track)
                        runs.append((c, self.host.gen[c]))
                        sides["start"]["host"] += 1
                    else:
                        assert first.answer == "done", f"{note}: handover START refused"
                        assert host_status & rm.CMD_ST_REFUSED, \
                            f"{note}: host START after the handover START not refused"
                        sides["start"]["handover"] += 1
                    model = await self.finish_job(desc, count, set(self.POOL),
                                                  self.chan_states, refuse, note)
                else:
                    model = await self.finish_job(desc, count, self.pool, self.chan_states, (),
                                                  note)
                    assert model.handover.chan == c, f"{note}: {model.handover.chan}"
                    assert first.chan == c and first.answer == "done", f"{note}: {first}"
                    self.delays["ho"].append(first.cycle - t_pub)
                    if case == "pool_after":
                        t0 = await self.clear_pool_bit(c)
                        fall = self.probe.pool_fall(c, t0)
                        self.delays["pool"].append(fall - t0)
                    elif case == "start_after":
                        await self.stage_host_start(c, k + 1)
                        t0 = await self.issue(c, rm.CHAN_OP_START)
                        status = await self.cmd_status()
                        assert status & rm.CMD_ST_REFUSED, \
                            f"{note}: host START of the handed-over channel not refused"
                        self.delays["host"].append(
                            self.probe.commands(c, t0, OP_START)[0].cycle - t0)
                    elif case == "stop_after":
                        gen = self.host.gen[c]
                        await self.wait_runs([(c, gen)])
                        await self.stop_runs([c])
                        track = await self.stage_host_start(c, k + 1)
                        await self.issue(c, rm.CHAN_OP_START)
                        status = await self.cmd_status()
                        assert not status & rm.CMD_ST_REFUSED, f"{note}: restart refused"
                        self.host_run(track)
                        runs.append((c, self.host.gen[c]))
            ho = model.handover
            runs.append((ho.chan, self.host.gen[ho.chan]))
            await self.wait_runs(runs)
            info = race_info if case.endswith("_race") else \
                f"delays {dict((n, v[-1:]) for n, v in self.delays.items())}"
            self.report(f"acq race {case}: channel {c}: handover to {ho.chan}, runs {runs}, "
                        f"{info}")
            await self.stop_runs(sorted({r[0] for r in runs}))
        await self.wait_stopped()
        self.run_sb.final_check()
        if self.grant_run:
            self.check_grant_sweep()
        if random_run:
            self.report(f"acq race: sides taken at random {sides}")
            for kind, counts in sides.items():
                assert all(counts.values()), f"the random {kind} races fell on one side only " \
                    f"({counts}): the window is not centred on the handover command"

    # ---- Grant cases ------------------------------------------------------------------------
    def grant_offsets_left(self):
        """The next offset of the grant sweep not yet hit, or None when all are."""
        hit = {h["rel"] for h in self.grant_hits}
        tried = [h["want"] for h in self.grant_hits]
        for rel in range(GRANT_FIRST, GRANT_LAST + 1):
            if rel not in hit and tried.count(rel) < GRANT_TRIES:
                return rel
        return None

    async def start_grant(self, c: int, c2: int, k: int, desc, count: int, note: str, runs):
        """A host START of c, then the handover START to c checked `want` cycles from c's
        first grant offer (predicted from the measured delays); returns the model's result."""
        want = self.grant_offsets_left()
        med = {n: statistics.median(v) for n, v in self.delays.items()}
        track = await self.stage_host_start(c, k + 1)
        t_pub = self.cycle()
        await self.acq_host.submit(desc)
        wait = int(med["ho"] + 1 - med["host"] - med["first"] - want) - (self.cycle() - t_pub)
        assert wait >= 0, f"{note}: the host START cannot be placed {want} cycles from the " \
            f"first grant (delays {med})"
        await Timer(max(1, wait) * self.tb_cfg.core_ps, "ps")
        t0 = await self.issue(c, rm.CHAN_OP_START)
        status = await self.cmd_status()
        if not status & rm.CMD_ST_REFUSED:
            self.host_run(track)
            runs.append((c, self.host.gen[c]))
        await self.wait_job_records(count)
        await self.answered(lambda: self.handover_events(t_pub))
        host_ev = self.probe.commands(c, t0, OP_START)[0]
        self.delays["host"].append(host_ev.cycle - t0)
        to_c = [e for e in self.handover_events(t_pub) if e.chan == c]
        if status & rm.CMD_ST_REFUSED:
            # The job's handover came before the placed host START: the page's other order.
            assert to_c and to_c[0].cycle < host_ev.cycle and to_c[0].answer == "done", \
                f"{note}: host START refused, handover commands {self.handover_events(t_pub)}"
            self.delays["ho"].append(to_c[0].cycle - t_pub)
            self.grant_hits.append({"want": want, "rel": None, "offer": None})
            self.report(f"acq race grant: handover START to {c} in cycle {to_c[0].cycle} "
                        f"before the host START (cycle {host_ev.cycle}), which was refused")
            model = await self.finish_job(desc, count, self.pool, self.chan_states, (), note)
            assert model.handover.chan == c, f"{note}: handover to {model.handover.chan}"
            return model
        assert to_c, f"{note}: no handover START to channel {c} (host START in cycle " \
            f"{host_ev.cycle}, handover commands {self.handover_events(t_pub)})"
        ho = to_c[0]
        # The job's own delay: the handover's offer, which waits in the arbiter while the host
        # START is in flight.
        offers = [cyc for cyc, _ in self.probe.ho_offers if cyc >= t_pub]
        self.delays["ho"].append(offers[0] - t_pub)
        assert host_ev.cycle < ho.cycle, f"{note}: handover START before the host START"
        first = self.grants.of(c, host_ev.cycle)
        assert first and first[0].first, f"{note}: no first grant of channel {c}"
        predicted = host_ev.cycle + med["first"]
        rel = ho.cycle + 1 - int(predicted)
        wait_ho = ho.answer_cycle - (ho.cycle + 1)
        bound = command_bound(OP_HANDOVER, self.epoch_samples // self.cfg["lane_samples"] + 1)
        self.report(f"acq race grant: handover START to {c} offered in cycle {offers[0]}, "
                    f"checked in cycle {ho.cycle + 1}, {rel:+d} from the predicted first grant "
                    f"offer (offered in cycle {first[0].offer}; host START at the scheduler in "
                    f"cycle {host_ev.cycle}, answered in {host_ev.answer_cycle}), {ho.answer} "
                    f"after {wait_ho} cycles")
        assert ho.answer == "refused", f"{note}: handover START to the starting channel {c} " \
            f"{ho.answer}"
        assert wait_ho <= bound, f"{note}: the handover START answered {wait_ho} cycles after " \
            f"its check, bound {bound}"
        self.grant_hits.append({"want": want, "rel": rel, "offer": first[0].offer - ho.cycle - 1})
        model = await self.finish_job(desc, count, set(self.POOL), self.chan_states, (c,), note)
        assert model.handover.chan == c2, f"{note}: handover to {model.handover.chan}"
        return model

    def check_grant_sweep(self) -> None:
        rels = sorted({h["rel"] for h in self.grant_hits if h["rel"] is not None})
        self.report(f"acq race grant: handover START checked at offsets {rels} from the first "
                    f"grant offer of its channel ({len(self.grant_hits)} jobs)")
        missing = sorted(set(range(GRANT_FIRST, GRANT_LAST + 1)) - set(rels))
        assert not missing, f"offsets {missing} from the first grant not swept"

    async def wait_stopped(self) -> None:
        """A stopped run gives at most one more record (an epoch already closed) after its
        STOP was answered."""
        await Timer(2 * self.epoch_samples * self.tb_cfg.rf_ps[0], "ps")
        await self.ring_host.poll_once()
        for (chan, gen), n in self.stopped.items():
            now = self.run_sb.count(chan, gen)
            assert now <= n + 1, f"channel {chan} generation {gen}: {now - n} records after " \
                "its STOP"
