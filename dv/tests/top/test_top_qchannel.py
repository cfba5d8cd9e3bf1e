"""acg_top Q-Channel device (integration page, "Q-Channel"), with acg_qchannel_checker bound
(any rule it finds broken stops the simulation and fails the test):

* idle after reset: QACTIVE low; a request is accepted (QACCEPTn low, QDENY never high) about 3
  core cycles after QREQn falls, held for as long as QREQn stays low, and QACCEPTn rises about
  3 core cycles after the withdrawal; repeated with random hold times;
* a band running: QACTIVE high; a request is denied (QDENY high, QACCEPTn high), the denial is
  kept while the band stops meanwhile (QACTIVE falls) until QREQn rises, then QDENY falls;
  the next request, with the block idle, is accepted;
* a channel starting (a legal START on a band that does not run): QACTIVE high and a request
  denied; after STOP the block is idle again and accepted; a channel in configuration error is
  not activity (QACTIVE low, request accepted);
* random activity (bands and a channel switched on and off; a stop of the channel's band while it
  is starting makes it ChanOverrun, which is no activity) and requests at random times; each
  answer is accept exactly when the block was idle when the request was made.
"""

import pyuvm
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge

from env.regs import regmap as rm
from env.regs import regs_chan as rc
from env.regs.regs_bus import OKAY
from env.regs.regs_test_base import RegsTestBase

# "answers every change of QREQn about 3 core cycles later": two synchronizer stages and the
# state register; the request is driven between core clock edges.
ANSWER_MIN_CYCLES = 2
ANSWER_MAX_CYCLES = 5
# Core cycles from the answered register access that changes the activity to QACTIVE.
ACTIVE_SETTLE_CYCLES = 8
# chan_state_e
CHAN_IDLE = 0
CHAN_STARTING = 1
CHAN_OVERRUN = 3
CHAN_CFG_ERROR = 4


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

    async def wait_answer(self, want: tuple[int, int], what: str) -> int:
        """Core rising edges until the pins read want; fails outside the answer window or if
        the pins pass through any other value."""
        start = self.pins()
        for cycle in range(1, ANSWER_MAX_CYCLES + 1):
            await RisingEdge(self.dut.clk_core_o)
            await FallingEdge(self.dut.clk_core_o)
            now = self.pins()
            if now == want:
                assert cycle >= ANSWER_MIN_CYCLES, f"{what}: answered after {cycle} cycles"
                return cycle
            assert now == start, f"{what}: pins (QACCEPTn, QDENY) went {start} -> {now}, " \
                f"expected {want}"
        raise AssertionError(f"{what}: pins still {self.pins()} after {ANSWER_MAX_CYCLES} core "
                             f"cycles, expected {want}")

    async def request(self, expect: str) -> None:
        await FallingEdge(self.dut.clk_core_o)
        assert self.pins() == (1, 0), f"request from {self.pins()}, not Q_RUN"
        self.dut.qreq_ni.value = 0
        want = (0, 0) if expect == "accepted" else (1, 1)
        await self.wait_answer(want, f"request ({expect} expected)")
        if expect == "accepted":
            self.accepts += 1
        else:
            self.denies += 1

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

    async def check_band_denied(self):
        await self.band(0, True)
        assert self.qactive(), "QACTIVE low with band 0 running"
        await self.request("denied")
        await self.hold(self.rng.randint(2, 30), (1, 1))
        # The band stops while the denial stands: QACTIVE falls, the denial stays.
        await self.band(0, False)
        assert not self.qactive(), "QACTIVE high after band 0 stopped"
        await self.hold(4, (1, 1))
        await self.withdraw()
        await self.handshake("accepted", self.rng.randint(2, 30))

    async def check_channel_denied(self):
        nch = self.cfg["num_channels"]
        chan = nch - 1
        cfg, start, shadow = rc.lfsr_channel()
        await self.chan.stage(cfg, start, shadow)
        status = await self.chan.command(chan, rm.CHAN_OP_START)
        assert status == rm.CMD_ST_DONE, f"START: CHAN_CMD_STATUS {status:#x}"
        await self.settle()
        assert self.qactive(), "QACTIVE low with a channel starting"
        await self.handshake("denied", self.rng.randint(2, 30))
        status = await self.chan.command(chan, rm.CHAN_OP_STOP)
        assert status == rm.CMD_ST_DONE, f"STOP: CHAN_CMD_STATUS {status:#x}"
        await self.settle()
        assert not self.qactive(), "QACTIVE high after the channel stopped"
        await self.handshake("accepted", self.rng.randint(2, 30))
        # A channel in ChanCfgError is not activity.
        await self.chan.stage(dict(cfg, epoch_periods=0), start, shadow)
        await self.chan.command(chan, rm.CHAN_OP_START)
        assert await self.chan.state(chan) == CHAN_CFG_ERROR, "channel not in ChanCfgError"
        await self.settle()
        assert not self.qactive(), "QACTIVE high with only a channel in configuration error"
        await self.handshake("accepted", self.rng.randint(2, 30))

    async def check_random(self):
        """Random band switches and channel commands; the channel's state follows the
        architecture page ("Overrun and errors"): a START makes it ChanStarting (it has no
        samples, so it never runs), a stop of its band while it is starting makes it
        ChanOverrun, a STOP makes it idle. Activity: a band running or the channel starting."""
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
            await self.handshake("denied" if busy else "accepted", self.rng.randint(2, 40))
        for b, on in running.items():
            if on:
                await self.band(b, False)
        await self.chan.command(chan, rm.CHAN_OP_STOP)
        await self.settle()
        assert not self.qactive(), "QACTIVE high at the end with nothing running"
