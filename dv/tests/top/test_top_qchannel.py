"""acg_top Q-Channel device (integration page, "Q-Channel"; power control unit page, "Quiesce
sequence"), with acg_qchannel_checker bound (any rule it finds broken stops the simulation and
fails the test). The device now drains before it answers: a block with bands running or
channels started (and nothing that blocks the drain) is quiesced, not denied.

* idle after reset: QACTIVE low; a request is accepted (QACCEPTn low, QDENY never high) within
  the drain of an idle block (at least 2 core cycles, at most IDLE_ACCEPT_MAX), held for as long
  as QREQn stays low, and QACCEPTn rises 2 to 5 core cycles after the withdrawal; repeated with
  random hold times; PWR_STATUS stopped with the accepted bit;
* a band running: QACTIVE high; a request is accepted and stops the band with cause quiesce
  (BAND_STATUS running clear, bit 4 set, W1C; BAND_CTRL enable kept), QACTIVE falls; after the
  withdrawal the band runs again only at its next enable (0, then 1);
* after every accept QACTIVE is low until the first register access, which raises it (the
  wake request of an access while quiesced) until Q_EXIT;
* a channel starting (a legal START on a band that does not run): QACTIVE high; a request is
  accepted and the channel goes to ChanQuiesced with its PWR_QSTOP bit (W1C); a channel in
  configuration error is no activity and is left in ChanCfgError (QACTIVE low, accepted, no
  PWR_QSTOP bit);
* random activity (bands and a channel switched on and off; a stop of the channel's band while
  it is starting makes it ChanOverrun, which is no activity) and requests at random times: each
  request accepted, with every running band stopped by the quiesce and a starting channel
  stopped (ChanQuiesced) with its PWR_QSTOP bit, the states checked against this model after
  each answer.
"""

import pyuvm
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge

from env.pwr import pwr_regmap as pr
from env.regs import regmap as rm
from env.regs import regs_chan as rc
from env.regs.regs_bus import OKAY
from env.regs.regs_test_base import RegsTestBase

# "answers every change of QREQn about 3 core cycles later": two synchronizer stages and the
# state register; the request is driven between core clock edges.
ANSWER_MIN_CYCLES = 2
ANSWER_MAX_CYCLES = 5
# An accept follows the drain, flush and stop steps of an idle block (a few cycles each).
IDLE_ACCEPT_MAX = 64
# Core cycles from the answered register access that changes the activity to QACTIVE.
ACTIVE_SETTLE_CYCLES = 8
# chan_state_e
CHAN_IDLE = 0
CHAN_STARTING = 1
CHAN_OVERRUN = 3
CHAN_CFG_ERROR = 4
CHAN_QUIESCED = 5


@pyuvm.test()
class TopQChannelTest(RegsTestBase):
    """Accept, deny, withdrawal and QACTIVE."""

    WATCHDOG_CYCLES = 4_000_000

    async def run_body(self):
        self.chan = rc.ChanHost(self.env.regs)
        self.accepts = 0
        self.denies = 0
        await self.core_cycles(ACTIVE_SETTLE_CYCLES)
        assert not self.qactive(), "QACTIVE high after reset with nothing running"
        for _ in range(4):
            await self.handshake(expect="accepted", hold=self.rng.randint(2, 60))
        await self.check_band_denied()
        await self.check_channel_denied()
        await self.check_random()
        self.report(f"Q-Channel: {self.accepts} accepted, {self.denies} denied")

    # ---- Pins ------------------------------------------------------------------------------
    def qactive(self) -> bool:
        return bool(int(self.dut.qactive_o.value))

    def pins(self) -> tuple[int, int]:
        return int(self.dut.qaccept_no.value), int(self.dut.qdeny_o.value)

    async def wait_answer(self, want: tuple[int, int], what: str,
                          max_cycles: int = ANSWER_MAX_CYCLES) -> int:
        """Core rising edges until the pins read want; fails outside the answer window or if
        the pins pass through any other value."""
        start = self.pins()
        for cycle in range(1, max_cycles + 1):
            await RisingEdge(self.dut.clk_core_o)
            await FallingEdge(self.dut.clk_core_o)
            now = self.pins()
            if now == want:
                assert cycle >= ANSWER_MIN_CYCLES, f"{what}: answered after {cycle} cycles"
                return cycle
            assert now == start, f"{what}: pins (QACCEPTn, QDENY) went {start} -> {now}, " \
                f"expected {want}"
        raise AssertionError(f"{what}: pins still {self.pins()} after {max_cycles} core "
                             f"cycles, expected {want}")

    async def request(self, expect: str) -> None:
        await FallingEdge(self.dut.clk_core_o)
        assert self.pins() == (1, 0), f"request from {self.pins()}, not Q_RUN"
        self.dut.qreq_ni.value = 0
        want = (0, 0) if expect == "accepted" else (1, 1)
        await self.wait_answer(want, f"request ({expect} expected)", IDLE_ACCEPT_MAX)
        if expect == "accepted":
            # Before any register access: an access while quiesced raises QACTIVE (the wake
            # request from the bus clock) until Q_EXIT.
            await self.settle()
            assert not self.qactive(), "QACTIVE high in Q_STOPPED with nothing left running"
        status = await self.env.regs.read(pr.PWR_STATUS)
        if expect == "accepted":
            self.accepts += 1
            assert pr.state(status) == pr.PWR_STOPPED and status & pr.ST_ACCEPTED, \
                f"accepted: PWR_STATUS {status:#x}"
        else:
            self.denies += 1
            assert pr.state(status) == pr.PWR_DENIED and status & pr.ST_DENIED, \
                f"denied: PWR_STATUS {status:#x}"
        await self.env.regs.write(pr.PWR_STATUS, pr.ST_ACCEPTED | pr.ST_DENIED)
        if expect == "accepted":
            await self.settle()
            assert self.qactive(), "QACTIVE low in Q_STOPPED after register accesses"

    async def withdraw(self) -> None:
        await FallingEdge(self.dut.clk_core_o)
        self.dut.qreq_ni.value = 1
        await self.wait_answer((1, 0), "withdrawal")

    async def hold(self, cycles: int, want: tuple[int, int]) -> None:
        for _ in range(cycles):
            await FallingEdge(self.dut.clk_core_o)
            assert self.pins() == want, f"answer {want} not held: pins {self.pins()}"

    async def handshake(self, expect: str, hold: int) -> None:
        await self.request(expect)
        await self.hold(hold, (0, 0) if expect == "accepted" else (1, 1))
        await self.withdraw()

    async def settle(self) -> None:
        await ClockCycles(self.dut.clk_core_o, ACTIVE_SETTLE_CYCLES)

    # ---- Activity ------------------------------------------------------------------------------
    async def band(self, band: int, on: bool) -> None:
        port = band
        await self.expect_write(rm.band_reg(band, rm.BAND_CTRL), rm.band_ctrl(on, port), OKAY,
                                "BAND_CTRL")
        await self.env.regs.poll(rm.band_reg(band, rm.BAND_STATUS), rm.BAND_ST_RUNNING,
                                 rm.BAND_ST_RUNNING if on else 0, 5000)
        await self.settle()

    async def restart_band(self, band: int) -> None:
        """A band stopped by a quiesce runs again only at its next enable: write 0, then 1."""
        await self.expect_write(rm.band_reg(band, rm.BAND_CTRL), rm.band_ctrl(False, band), OKAY,
                                "BAND_CTRL disable")
        await self.band(band, True)

    async def check_quiesce_stopped(self, bands: list[int]) -> None:
        """After an accept: every band of the list stopped with cause quiesce, its enable
        kept; the cause cleared (W1C)."""
        for b in bands:
            status = await self.env.regs.read(rm.band_reg(b, rm.BAND_STATUS))
            assert status == pr.BAND_ST_QUIESCE, f"band {b}: BAND_STATUS {status:#x} after the " \
                "accept, expected stopped by a quiesce"
            ctrl = await self.env.regs.read(rm.band_reg(b, rm.BAND_CTRL))
            assert ctrl & 1, f"band {b}: BAND_CTRL {ctrl:#x}, the enable was cleared"
            await self.expect_write(rm.band_reg(b, rm.BAND_STATUS), pr.BAND_ST_QUIESCE, OKAY,
                                    "BAND_STATUS W1C")

    async def check_band_denied(self):
        """A running band no longer makes the device deny: the drain stops it."""
        await self.band(0, True)
        assert self.qactive(), "QACTIVE low with band 0 running"
        await self.request("accepted")
        await self.check_quiesce_stopped([0])
        await self.hold(self.rng.randint(2, 30), (0, 0))
        await self.withdraw()
        await self.settle()
        status = await self.env.regs.read(rm.band_reg(0, rm.BAND_STATUS))
        assert status == 0, f"BAND_STATUS {status:#x}: the band ran again without an enable"
        await self.restart_band(0)
        await self.band(0, False)
        await self.handshake("accepted", self.rng.randint(2, 30))

    async def qstop_check(self, mask: int) -> None:
        """PWR_QSTOP against a mask over all channels (bit j of word w: channel 32 w + j);
        the set bits are cleared (W1C)."""
        for w in range((self.cfg["num_channels"] + 31) // 32):
            want = (mask >> (32 * w)) & 0xFFFFFFFF
            got = await self.env.regs.read(pr.qstop(w))
            assert got == want, f"PWR_QSTOP[{w}] {got:#x}, expected {want:#x}"
            if want:
                await self.expect_write(pr.qstop(w), want, OKAY, f"PWR_QSTOP[{w}] W1C")

    async def check_channel_denied(self):
        """A starting channel no longer makes the device deny: the quiesce stops it."""
        nch = self.cfg["num_channels"]
        chan = nch - 1
        cfg, start, shadow = rc.lfsr_channel()
        await self.chan.stage(cfg, start, shadow)
        status = await self.chan.command(chan, rm.CHAN_OP_START)
        assert status == rm.CMD_ST_DONE, f"START: CHAN_CMD_STATUS {status:#x}"
        await self.settle()
        assert self.qactive(), "QACTIVE low with a channel starting"
        await self.request("accepted")
        await self.qstop_check(1 << chan)
        await self.hold(self.rng.randint(2, 30), (0, 0))
        await self.withdraw()
        got = await self.chan.state(chan)
        assert got == CHAN_QUIESCED, f"starting channel in state {got} after the accepted " \
            "quiesce, not ChanQuiesced"
        await self.settle()
        assert not self.qactive(), "QACTIVE high after the quiesce stopped the channel"
        await self.handshake("accepted", self.rng.randint(2, 30))
        # A channel in ChanCfgError is not activity and is left as it is.
        await self.chan.stage(dict(cfg, epoch_periods=0), start, shadow)
        await self.chan.command(chan, rm.CHAN_OP_START)
        assert await self.chan.state(chan) == CHAN_CFG_ERROR, "channel not in ChanCfgError"
        await self.settle()
        assert not self.qactive(), "QACTIVE high with only a channel in configuration error"
        await self.request("accepted")
        await self.qstop_check(0)
        await self.hold(self.rng.randint(2, 30), (0, 0))
        await self.withdraw()
        assert await self.chan.state(chan) == CHAN_CFG_ERROR, "ChanCfgError changed by a quiesce"

    async def check_random(self):
        """Random band switches and channel commands; the channel's state follows the
        architecture page ("Overrun and errors"): a START makes it ChanStarting (it has no
        samples, so it never runs), a stop of its band while it is starting makes it
        ChanOverrun, a STOP makes it idle. Activity: a band running or the channel starting.
        Every request is accepted: running bands stop with cause quiesce (their enable kept,
        so they run again at their next enable), a starting channel stops with cause quiesce
        (ChanQuiesced, power control unit page, "Quiesce sequence") and its PWR_QSTOP bit."""
        bands = self.cfg["num_bands"]
        chan = 0
        cfg, start, shadow = rc.lfsr_channel()
        await self.chan.stage(cfg, start, shadow)
        running = {b: False for b in range(bands)}
        state = CHAN_IDLE
        for _ in range(12):
            kind = self.rng.randrange(bands + 1)
            if kind < bands:
                running[kind] = not running[kind]
                await self.band(kind, running[kind])
                if kind == cfg["band"] and not running[kind] and state == CHAN_STARTING:
                    state = CHAN_OVERRUN
            else:
                op = rm.CHAN_OP_STOP if state == CHAN_STARTING else rm.CHAN_OP_START
                status = await self.chan.command(chan, op)
                assert status == rm.CMD_ST_DONE, f"channel op {op}: status {status:#x}"
                state = CHAN_STARTING if op == rm.CHAN_OP_START else CHAN_IDLE
                await self.settle()
            got = await self.chan.state(chan)
            assert got == state, f"channel {chan} state {got}, expected {state} (bands {running})"
            busy = state == CHAN_STARTING or any(running.values())
            assert self.qactive() == busy, f"QACTIVE {self.qactive()} with bands {running} " \
                f"and channel {chan} in state {state}"
            await ClockCycles(self.dut.clk_core_o, self.rng.randint(0, 50))
            await self.request("accepted")
            await self.check_quiesce_stopped([b for b, on in running.items() if on])
            await self.qstop_check(1 << chan if state == CHAN_STARTING else 0)
            await self.hold(self.rng.randint(2, 40), (0, 0))
            await self.withdraw()
            if state == CHAN_STARTING:
                state = CHAN_QUIESCED
            got = await self.chan.state(chan)
            assert got == state, f"channel {chan} state {got} after the quiesce, expected {state}"
            for b, on in running.items():
                if on:
                    await self.restart_band(b)
        for b, on in running.items():
            if on:
                await self.band(b, False)
        await self.chan.command(chan, rm.CHAN_OP_STOP)
        await self.settle()
        assert not self.qactive(), "QACTIVE high at the end with nothing running"
