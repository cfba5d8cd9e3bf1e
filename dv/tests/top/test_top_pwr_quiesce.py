"""acg_top draining quiesce with running channels and pending records (power control unit
page, "Quiesce sequence"; integration page, "Q-Channel"; requirements corner case "a quiesce
arriving during an errored burst with records pending"), one case per run chosen by +case, on
the tracking scenario of PwrTrackBase (four channels, loops open, every epoch record compared
bit for bit with the model), the Q-Channel checker bound:

Requests that need work in progress are timed by DrainProbe at a slot grant, when a channel's
epoch close begins (between slots a channel is already at its epoch boundary and the lanes
are parked, so a request there finds nothing to complete).

* drain: PWR_DRAIN_LIMIT four epochs; a request with the channels running and records pending
  (at a slot grant): accepted once the drain has completed the granted channel's epoch, parked
  the lanes, flushed the records (with the epoch ring's threshold event, the only one
  possible: the ring's count is raised out of reach and its timeout cleared before the
  request) and received every B; then the channels are stopped with cause quiesce
  (ChanQuiesced, PWR_QSTOP), every closed epoch's record is in memory and exposed, the band is
  stopped with cause quiesce; after the withdrawal QACTIVE falls, and the band runs again at its
  next enable;
* deny_limit: PWR_DRAIN_LIMIT of 200 cycles, shorter than an epoch close from its slot grant
  (measured), the request at such a grant: denied with DenyLimit, PWR_DRAIN_CYCLES the limit,
  and the block runs on: every record of the later epochs equal to the model, every channel
  running;
* deny_full: the epoch ring of 4 slots, the host stops freeing them: once the ring is full, the
  request at the next slot grant, so that the epoch's record is offered at the full ring's
  input during the drain: denied with DenyRingFull; the host frees the slots and every record
  arrives (none dropped);
* deny_error: the snapshot ring stopped on an error (a snapshot written into a window of the
  memory that answers SLVERR): denied at once (2 to 5 core cycles) with DenyRingError; the
  epoch records keep flowing;
* limit_zero, limit_exact: PWR_DRAIN_LIMIT 0 and a limit equal to the drain's length (the
  methods' descriptions); every deny names DenyLimit with PWR_DRAIN_CYCLES the limit, an
  accept's PWR_DRAIN_CYCLES is at most the limit, and no assertion fires;
* errored: write responses 150 to 400 bus cycles after the burst (+axi_mem=b_late); a sweep of
  points, each one burst of the epoch ring, for a slot a few records ahead of the exposed ones,
  answered with an error, and QREQn lowered a chosen number of bus cycles before that burst's B
  is due (ERRORED_SWEEP: the drain waiting in its flush for the B, the request meeting it, the
  ring already stopped; with +random six points, the slot, SLVERR or DECERR and the coalescing
  count from the seed; +sweep=a,b,... names the points). Each request is denied with
  DenyRingError (the ring is stopped on an error by the time the drain could complete); nothing
  is stopped (every channel and the band run, PWR_QSTOP 0), the error is logged with the
  burst's address and response and the error event; then the host clears the error and enables
  the ring again. Nothing lost: every exposed record equals the model's, in epoch order, and
  once the channels are stopped, the records exposed by all the runs plus RING_DROPPED equal
  the epochs the channels closed; the channels ran on until stopped; finally a request is
  accepted with the band stopped by the quiesce.
"""

import collections
import random

import cocotb
import pyuvm
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge
from cocotb.utils import get_sim_time
from cocotbext.axi import AxiResp

from env.pwr import pwr_regmap as pr
from env.pwr.drain_probe import DrainProbe
from env.pwr.pwr_track_base import CHAN_RUNNING, PwrTrackBase
from env.regs import regmap as rm
from env.snap import snap_regmap as sr
from env.top.error_window import ErrorWindow
from env.top.top_track_base import RING_BASE, RING_SIZE_CODE

ANSWER_AT_ONCE = 5
# Bus cycles from QREQn falling to the errored burst's B (negative: after it): the drain waiting
# in its flush for that B, the request meeting the B at the synchronizers, the ring already
# stopped when the request is seen.
# Drain-limit edges: requests at limit 0; the limit of the timed requests and their spread in
# edges either side of the drain completing at the limit; the limits tried with every term
# drained; edges every term is drained before a request counts as "drained long before".
LIMIT_ZERO_REQUESTS = 6
LIMIT_EXACT = 8
LIMIT_EXACT_SPREAD = 4
LIMIT_STEPS = 32
QUIET_CYCLES = 200
ERRORED_SWEEP = (120, 48, 16, 8, 4, 2, 1, 0, -2, -8)
RANDOM_POINTS = 6
SNAP_RING_BASE = 0x0090_0000
SMALL_RING = 2


@pyuvm.test()
class TopPwrQuiesceTest(PwrTrackBase):
    """One quiesce case (+case) during tracking."""

    async def set_up_host(self, tracks, engine):
        await super().set_up_host(tracks, engine)
        if cocotb.plusargs.get("case", "drain") == "deny_full":
            # The ring has written nothing yet: enable it again with four slots.
            r = rm.RING_EPOCH
            await self.env.regs.write(rm.reg(r, rm.CTRL), rm.ctrl_value(SMALL_RING, 4, False))
            await self.env.regs.write(rm.reg(r, rm.CTRL), rm.ctrl_value(SMALL_RING, 4))
            status = await self.env.regs.read(rm.reg(r, rm.STATUS))
            assert status & rm.STATUS_RUNNING, f"epoch ring of 4 slots: RING_STATUS {status:#x}"
            self.ring_host.attach(RING_BASE, SMALL_RING)

    async def run_body(self):
        case = cocotb.plusargs.get("case", "drain")
        self.rng = random.Random(int(cocotb.plusargs.get("seed", 1)))
        if case == "errored":
            self.sweep = ERRORED_SWEEP
            if "random" in cocotb.plusargs:
                self.sweep = [self.rng.randint(-8, 140) for _ in range(RANDOM_POINTS)]
            if "sweep" in cocotb.plusargs:
                self.sweep = [int(v) for v in cocotb.plusargs["sweep"].split(",")]
            # Each point takes up to about three epochs (the errored burst, the restart).
            self.EPOCHS = self.FIRST_RECORDS + 4 + 3 * len(self.sweep)
        if case.startswith("limit_"):
            self.EPOCHS = self.FIRST_RECORDS + 6 + 2 * LIMIT_EXACT_SPREAD + LIMIT_ZERO_REQUESTS
        await self.start()
        await getattr(self, f"case_{case}")()
        await self.play
        await self.drain()

    @property
    def limit_cycles(self) -> int:
        return pr.DRAIN_LIMIT_RESET + 64

    # ---- Cases ---------------------------------------------------------------------------
    async def case_drain(self):
        regs = self.env.regs
        r = rm.RING_EPOCH
        # Four epochs: more than an open epoch needs to complete (power control page, the limit).
        self.drain_limit = 4 * self.epoch_cycles
        await regs.write(pr.PWR_DRAIN_LIMIT, self.drain_limit)
        await regs.write(rm.reg(r, rm.TIMEOUT), 0)
        await regs.write(rm.reg(r, rm.CTRL), rm.ctrl_value(9, 0xFFFF))
        await self.core_cycles(64)
        await regs.write(rm.IRQ_STATUS, rm.IRQ_RING_EPOCH)
        await self.ring_host.poll_once()
        # The request as the lanes begin the slots of an epoch's close: those epochs complete
        # in the drain and their records are pending at the flush.
        granted = await DrainProbe(self.dut, self.cfg).grant(2 * self.epoch_cycles)
        before = self.received()
        answer, cycles = await self.qch.request(self.drain_limit + 64)
        if answer != "accepted":
            st = await regs.read(pr.PWR_STATUS)
            raise AssertionError(f"drain: request {answer} after {cycles} core cycles "
                                 f"(PWR_STATUS {st:#x}, deny reason {pr.deny_reason(st)})")
        await self.qch.check_status(pr.PWR_STOPPED, pr.DENY_NONE, pr.ST_ACCEPTED, "drain")
        drained = await regs.read(pr.PWR_DRAIN_CYCLES)
        assert 0 < drained < cycles, f"drain: PWR_DRAIN_CYCLES {drained}, answer after {cycles}"
        raw = await regs.read(rm.IRQ_RAW)
        assert raw & rm.IRQ_RING_EPOCH, f"drain: IRQ_RAW {raw:#x}: no threshold event for " \
            "the flushed records"
        self.report(f"drain: accepted {cycles} core cycles after the request, "
                    f"PWR_DRAIN_CYCLES {drained}")
        await self.check_parked(before, "drain", {granted})
        await self.core_cycles(16)
        assert not self.qch.qactive(), "drain: QACTIVE high after Q_EXIT with nothing running"
        await regs.write(rm.band_reg(0, rm.BAND_CTRL), rm.band_ctrl(False, 0))
        await regs.write(rm.band_reg(0, rm.BAND_CTRL), rm.band_ctrl(True, 0))
        await regs.poll(rm.band_reg(0, rm.BAND_STATUS), rm.BAND_ST_RUNNING, rm.BAND_ST_RUNNING,
                        timeout_ns=200_000)
        await regs.write(rm.band_reg(0, rm.BAND_CTRL), rm.band_ctrl(False, 0))

    async def case_deny_limit(self):
        regs = self.env.regs
        limit = 200
        probe = DrainProbe(self.dut, self.cfg)
        chan, busy = await probe.drain_after_grant(QUIET_CYCLES, 2 * self.epoch_cycles)
        assert busy > limit + 16, f"deny_limit: channel {chan}'s epoch close takes {busy} " \
            f"cycles from its slot grant, not enough to outlast the limit {limit}"
        await regs.write(pr.PWR_DRAIN_LIMIT, limit)
        # The request at a slot grant: the drain must let that epoch complete, which takes
        # longer than the limit.
        await probe.grant(2 * self.epoch_cycles, [chan])
        answer, cycles = await self.qch.request(limit + 64)
        assert answer == "denied", f"deny_limit: request {answer}"
        await self.qch.check_status(pr.PWR_DENIED, pr.DENY_LIMIT, pr.ST_DENIED, "deny_limit")
        drained = await regs.read(pr.PWR_DRAIN_CYCLES)
        assert drained == limit, f"deny_limit: PWR_DRAIN_CYCLES {drained}"
        await self.qch.withdraw()
        await self.qch.check_status(pr.PWR_RUN, pr.DENY_LIMIT, 0, "deny_limit, Q_RUN")
        self.report(f"deny_limit: denied after {cycles} core cycles, PWR_DRAIN_CYCLES {drained}")
        await self.check_ran_on("deny_limit")

    async def case_deny_full(self):
        regs = self.env.regs
        r = rm.RING_EPOCH
        await self.ring_host.detach()
        await regs.poll(rm.reg(r, rm.STATUS), rm.STATUS_FULL, rm.STATUS_FULL,
                        timeout_ns=4 * self.epoch_cycles * self.tb_cfg.core_ps // 1000)
        # The request as the next epoch's close begins: its records are offered to the full
        # ring during the drain.
        await DrainProbe(self.dut, self.cfg).grant(2 * self.epoch_cycles)
        answer, cycles = await self.qch.request(self.limit_cycles)
        assert answer == "denied", f"deny_full: request {answer}"
        await self.qch.check_status(pr.PWR_DENIED, pr.DENY_RING_FULL, pr.ST_DENIED, "deny_full")
        await self.qch.withdraw()
        self.ring_host.polling = True
        self.report(f"deny_full: denied {cycles} core cycles after the request")
        await self.check_ran_on("deny_full")
        dropped = await regs.read(rm.reg(r, rm.DROPPED))
        assert dropped == 0, f"deny_full: RING_DROPPED {dropped}"

    async def case_deny_error(self):
        regs = self.env.regs
        r = rm.RING_SNAP
        self.env.mem.add_error_window(ErrorWindow(SNAP_RING_BASE, 2 * rm.PAGE_BYTES))
        await regs.write(rm.reg(r, rm.BASE_LO), SNAP_RING_BASE)
        await regs.write(rm.reg(r, rm.BASE_HI), 0)
        await regs.write(rm.reg(r, rm.CTRL), rm.ctrl_value(1, 1))
        wr = await regs.read48(rm.band_reg(0, rm.WR_IDX_LO))
        await regs.write(sr.SNAP_CFG, sr.cfg_value(0, False))
        await regs.write(sr.SNAP_LEN, 8)
        await regs.write(sr.SNAP_START_LO, wr - 100)
        await regs.write(sr.SNAP_START_HI, 0)
        await regs.write(sr.SNAP_CMD, sr.CMD_ARM)
        await regs.poll(rm.reg(r, rm.STATUS), rm.STATUS_ERR_STOP, rm.STATUS_ERR_STOP,
                        timeout_ns=200_000)
        await self.core_cycles(8)
        answer, cycles = await self.qch.request(self.limit_cycles)
        assert answer == "denied" and cycles <= ANSWER_AT_ONCE, \
            f"deny_error: request {answer} after {cycles} core cycles, a deny at once expected"
        await self.qch.check_status(pr.PWR_DENIED, pr.DENY_RING_ERROR, pr.ST_DENIED,
                                    "deny_error")
        await self.qch.withdraw()
        self.report(f"deny_error: denied {cycles} core cycles after the request")
        await self.check_ran_on("deny_error")

    async def case_limit_zero(self):
        """PWR_DRAIN_LIMIT 0: no request can be accepted (the flush takes a cycle after the
        drain's first); each is denied with DenyLimit at the limit, with the block running
        on. Requests with every term drained long before, and at moments after a slot grant
        (an epoch's close in progress)."""
        regs = self.env.regs
        probe = DrainProbe(self.dut, self.cfg)
        span = 2 * self.epoch_cycles
        await regs.write(pr.PWR_DRAIN_LIMIT, 0)
        for k in range(LIMIT_ZERO_REQUESTS):
            if k % 2:
                await probe.grant(span)
                await self.core_cycles(self.rng.randint(0, 300))
            else:
                await probe.quiet(QUIET_CYCLES, span)
            await self.limit_request(0, f"limit_zero request {k}", accept=False)
        await regs.write(pr.PWR_DRAIN_LIMIT, pr.DRAIN_LIMIT_RESET)
        await self.check_ran_on("limit_zero")

    async def case_limit_exact(self):
        """A limit equal to the drain's length. Part 1, limit LIMIT_EXACT: for each channel
        the edges from its slot grant until the drain terms are drained for good are measured;
        then at later grants QREQn falls one edge later each time against that length, so
        that the terms become drained from a few cycles after the counter reaches the limit to
        a few cycles before it: in one of them the drain's part before the flush is exactly
        the limit. Part 2: with every term drained long before, limits 1, 2, ... until the
        first accept (the whole drain, flush included, equal to the limit). Every deny names
        DenyLimit with PWR_DRAIN_CYCLES the limit; an accept's PWR_DRAIN_CYCLES is at most the
        limit and leaves the channels parked and stopped with cause quiesce."""
        probe = DrainProbe(self.dut, self.cfg)
        span = 2 * self.epoch_cycles
        busy = collections.defaultdict(list)
        for _ in range(2 * len(self.tracks)):
            chan, cycles = await probe.drain_after_grant(QUIET_CYCLES, span)
            busy[chan].append(cycles)
        self.report(f"limit_exact: cycles from a slot grant to the drain terms drained, per "
                    f"channel: {dict(busy)}")
        # The channels whose epoch close took the same, most common length each time.
        steady = [v[0] for v in busy.values() if len(set(v)) == 1]
        assert steady, f"limit_exact: no channel with a repeating epoch close: {dict(busy)}"
        length = max(set(steady), key=steady.count)
        chans = [c for c, v in busy.items() if set(v) == {length}]
        await self.env.regs.write(pr.PWR_DRAIN_LIMIT, LIMIT_EXACT)
        for j in range(2 * LIMIT_EXACT_SPREAD + 1):
            chan = await probe.grant(span, chans)
            # QREQn falls at edge n + 1 after the grant; the counter starts about three
            # cycles later (the synchronizer, then the state register).
            n = length - LIMIT_EXACT - 4 - LIMIT_EXACT_SPREAD + j
            for _ in range(n):
                await FallingEdge(self.dut.clk_core_o)
            before = self.received()
            if await self.limit_request(LIMIT_EXACT, f"limit_exact channel {chan}, edge {n}"):
                await self.check_parked(before, "limit_exact", {chan})
                return
        for limit in range(1, LIMIT_STEPS):
            await self.env.regs.write(pr.PWR_DRAIN_LIMIT, limit)
            await probe.quiet(QUIET_CYCLES, span)
            before = self.received()
            if await self.limit_request(limit, f"limit_exact quiet, limit {limit}"):
                await self.check_parked(before, "limit_exact", set())
                return
        raise AssertionError(f"limit_exact: no request accepted with limits up to {limit}")

    async def limit_request(self, limit: int, what: str, accept: bool = True) -> bool:
        """One request, PWR_DRAIN_LIMIT written to limit before. A deny must name DenyLimit with
        PWR_DRAIN_CYCLES the limit (the drain counter never passes it); an accept (allowed with
        `accept`) must have PWR_DRAIN_CYCLES at most the limit. After a deny the request is
        withdrawn; returns True on an accept (Q_STOPPED held)."""
        regs = self.env.regs
        answer, cycles = await self.qch.request(limit + 64)
        st = await regs.read(pr.PWR_STATUS)
        drained = await regs.read(pr.PWR_DRAIN_CYCLES)
        self.report(f"{what}: {answer} after {cycles} core cycles, PWR_STATUS {st:#x}, "
                    f"PWR_DRAIN_CYCLES {drained}")
        if answer == "accepted":
            assert accept, f"{what}: accepted (PWR_STATUS {st:#x}, PWR_DRAIN_CYCLES {drained})"
            assert drained <= limit, f"{what}: accepted with PWR_DRAIN_CYCLES {drained} past " \
                f"the limit {limit}"
            await self.qch.check_status(pr.PWR_STOPPED, pr.DENY_NONE, pr.ST_ACCEPTED, what)
            return True
        await self.qch.check_status(pr.PWR_DENIED, pr.DENY_LIMIT, pr.ST_DENIED, what)
        assert drained == limit, f"{what}: denied with PWR_DRAIN_CYCLES {drained}, limit {limit}"
        await self.qch.withdraw()
        return False

    async def case_errored(self):
        regs = self.env.regs
        r = rm.RING_EPOCH
        randomized = "random" in cocotb.plusargs
        rng = self.rng
        assert self.env.mem.adversarial, "errored: needs the late write responses (+axi_mem)"
        count = rng.randint(1, 8) if randomized else 4
        if randomized:
            await regs.write(rm.reg(r, rm.CTRL), rm.ctrl_value(RING_SIZE_CODE, count))
        # Records of a stopped run are dropped: later records skip those epochs.
        self.rec_sb.gaps = True
        exposed = 0
        for k, before_b in enumerate(self.sweep):
            resp = rng.choice((AxiResp.SLVERR, AxiResp.DECERR)) if randomized else AxiResp.SLVERR
            ahead = rng.randint(2, 6) if randomized else 3
            exposed += await self.errored_point(k, before_b, resp, ahead)
            await self.restart_ring(count)
        # The block ran on: the channels keep running and closing epochs.
        first = {t.chan: (await self.read_context(t.chan))["epoch_idx"] for t in self.tracks}
        await self.core_cycles(2 * self.epoch_cycles)
        for t in self.tracks:
            ctx = await self.read_context(t.chan)
            assert ctx["state"] == CHAN_RUNNING and ctx["epoch_idx"] > first[t.chan], \
                f"errored: channel {t.chan} context {ctx}, epoch {first[t.chan]} before"
        # Nothing lost: stop the channels; records exposed + dropped = epochs closed.
        closed = 0
        for t in self.tracks:
            await self.host.stop_channel(t.chan)
        await self.core_cycles(4000)
        for t in self.tracks:
            closed += (await self.read_context(t.chan))["epoch_idx"]
        await self.ring_host.poll_once()
        self.rec_sb.final_check()
        exposed += await regs.read(rm.reg(r, rm.WR))
        await regs.write(rm.reg(r, rm.CTRL), rm.ctrl_value(RING_SIZE_CODE, count, False))
        await regs.poll(rm.reg(r, rm.STATUS), rm.STATUS_RUNNING, 0, timeout_ns=100_000)
        await self.core_cycles(16)
        dropped = await regs.read(rm.reg(r, rm.DROPPED))
        got = sum(self.received().values())
        assert got == exposed, f"errored: {got} records read, {exposed} exposed by the runs"
        assert exposed + dropped == closed, f"errored: {exposed} exposed + {dropped} dropped, " \
            f"{closed} epochs closed by the channels"
        self.report(f"errored: {len(self.sweep)} requests denied; {exposed} records exposed "
                    f"(equal to the model) + {dropped} dropped = {closed} epochs closed")
        # With no ring stopped and the channels stopped, a request is accepted.
        answer, cycles = await self.qch.request(self.limit_cycles)
        assert answer == "accepted", f"errored: last request {answer}"
        band = await regs.read(rm.band_reg(0, rm.BAND_STATUS))
        assert band == pr.BAND_ST_QUIESCE, f"errored: BAND_STATUS {band:#x} after the accept"
        await self.qch.withdraw()

    async def errored_point(self, k: int, before_b: int, resp: int, ahead: int) -> int:
        """One burst of the epoch ring, for the slot `ahead` records past the exposed ones,
        answered resp; QREQn falls before_b bus cycles before that burst's B is due (after it
        when negative). The request must be denied with DenyRingError and the block run on: no
        channel or band stopped, the error logged. Returns the records the run exposed."""
        regs = self.env.regs
        mem = self.env.mem
        r = rm.RING_EPOCH
        slot_bytes = rm.BEAT_BYTES * rm.epoch_slot_beats(self.cfg["num_fingers"])
        await self.ring_host.poll_once()
        slot = (await regs.read(rm.reg(r, rm.WR)) + ahead) % (1 << RING_SIZE_CODE)
        base = RING_BASE + slot * slot_bytes
        mem.add_error_window(ErrorWindow(base, slot_bytes, resp=resp, reads=False, count=1))
        burst = await self.wait_errored_burst(base, slot_bytes)
        b_time = cocotb.start_soon(self.wait_error_b())
        wait = burst.due - before_b - mem.responder.cycle()
        if wait > 0:
            await ClockCycles(self.dut.clk_bus_o, wait)
        answer, cycles = await self.qch.request(self.limit_cycles)
        b_ps = await b_time
        lead = round((b_ps - self.qch.lowered_ps) / self.tb_cfg.bus_ps)
        what = f"errored point {k}: {resp.name} to the burst at {burst.addr:#x} (B " \
            f"{burst.due - burst.last_w_cycle} bus cycles after its last W), QREQn fell {lead} " \
            f"bus cycles before its B"
        st = await regs.read(pr.PWR_STATUS)
        self.report(f"{what}: {answer} after {cycles} core cycles, PWR_STATUS {st:#x}")
        assert answer == "denied", f"{what}: request {answer} (PWR_STATUS {st:#x})"
        await self.qch.check_status(pr.PWR_DENIED, pr.DENY_RING_ERROR, pr.ST_DENIED, what)
        await self.qch.withdraw()
        await self.qch.check_status(pr.PWR_RUN, pr.DENY_RING_ERROR, 0, what)
        # Nothing stopped: every channel and the band run, no channel carries a quiesce stop.
        qstop = await regs.read(pr.qstop(0))
        assert qstop == 0, f"{what}: PWR_QSTOP[0] {qstop:#x}"
        for t in self.tracks:
            state = await self.host.chan_state(t.chan)
            assert state == CHAN_RUNNING, f"{what}: channel {t.chan} in state {state}"
        band = await regs.read(rm.band_reg(0, rm.BAND_STATUS))
        assert band == rm.BAND_ST_RUNNING, f"{what}: BAND_STATUS {band:#x}"
        # The error stopped the ring and was logged.
        status = await regs.read(rm.reg(r, rm.STATUS))
        assert status & rm.STATUS_ERR_STOP, f"{what}: RING_STATUS {status:#x}"
        err_addr = await regs.read48(rm.reg(r, rm.ERR_ADDR_LO))
        assert err_addr == burst.addr, f"{what}: RING_ERR_ADDR {err_addr:#x}"
        err_resp = await regs.read(rm.reg(r, rm.ERR_RESP))
        assert err_resp == rm.ERR_RESP_VALID | int(resp), f"{what}: RING_ERR_RESP {err_resp:#x}"
        raw = await regs.read(rm.IRQ_RAW)
        assert raw & rm.IRQ_DMA_ERROR, f"{what}: IRQ_RAW {raw:#x}: no DMA error event"
        assert not raw & rm.IRQ_CHAN_OVERRUN, f"{what}: IRQ_RAW {raw:#x}: a channel overran"
        await regs.write(rm.IRQ_STATUS, rm.IRQ_DMA_ERROR)
        # The run ends once its last burst is answered (ring Idle); what it exposed stays.
        await self.ring_host.detach()
        waited = 0
        while mem.responder.writes_open:
            assert waited < 4 * self.epoch_cycles, f"{what}: write bursts still open"
            await self.core_cycles(256)
            waited += 256
        await self.core_cycles(64)
        await self.ring_host.poll_once()
        return await regs.read(rm.reg(r, rm.WR))

    async def restart_ring(self, count: int) -> None:
        """The host clears the error stop and enables the epoch ring again (indices from 0).
        While the ring stays stopped on the error every record offered is counted in
        RING_DROPPED; one offered between the clear and the enable would be discarded
        uncounted. The channels' records come at their epoch closes, a few per epoch, so the
        restart follows a counted record and a quarter epoch without one; a record discarded
        in the gap all the same fails the final count (exposed + dropped = epochs closed)."""
        regs = self.env.regs
        r = rm.RING_EPOCH
        dropped = await regs.read(rm.reg(r, rm.DROPPED))
        quiet = 0
        changed = False
        step = self.epoch_cycles // 16
        for _ in range(64):
            await self.core_cycles(step)
            now = await regs.read(rm.reg(r, rm.DROPPED))
            changed, quiet = (True, 0) if now != dropped else (changed, quiet + step)
            dropped = now
            if changed and quiet >= self.epoch_cycles // 4:
                break
        else:
            raise AssertionError(f"errored: no quiet moment for the ring's restart (RING_DROPPED "
                                 f"{dropped})")
        await regs.write(rm.reg(r, rm.STATUS), rm.STATUS_ERR_STOP)
        await regs.write(rm.reg(r, rm.CTRL), rm.ctrl_value(RING_SIZE_CODE, count, False))
        await regs.write(rm.reg(r, rm.CTRL), rm.ctrl_value(RING_SIZE_CODE, count))
        status = await regs.read(rm.reg(r, rm.STATUS))
        assert status == rm.STATUS_RUNNING, f"errored: RING_STATUS {status:#x} after the restart"
        self.ring_host.attach(RING_BASE, RING_SIZE_CODE)

    async def wait_errored_burst(self, base: int, size: int):
        """Until the memory has taken every beat of the write burst that touches
        [base, base + size) and answers it an error; that burst (its due B cycle)."""
        writes = self.env.mem.responder.writes
        seen = len(writes)
        limit = 20 * self.epoch_cycles
        waited = 0
        while True:
            await RisingEdge(self.dut.clk_bus_o)
            waited += 1
            for burst in writes[seen:]:
                if burst.resp and burst.addr < base + size and base < burst.addr + \
                        burst.beats * rm.BEAT_BYTES:
                    return burst
            seen = len(writes)
            assert waited < limit, f"no burst to {base:#x} within {limit} bus cycles"

    async def wait_error_b(self) -> int:
        """Until a write response other than OKAY is taken; its simulation time."""
        dut = self.dut
        while True:
            await RisingEdge(dut.clk_bus_o)
            if int(dut.m_axi_bvalid_i.value) and int(dut.m_axi_bready_o.value) \
                    and int(dut.m_axi_bresp_i.value):
                return get_sim_time("ps")
