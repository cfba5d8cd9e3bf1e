"""Base of the quiesce tests with running channels (power control unit page, "Quiesce
sequence"): the tracking scenario of TopTrackTestBase (GPS L1 C/A satellites on port 0, loops
open, every epoch record in system memory compared bit for bit with the model chain's, in
epoch order per channel), run until FIRST_RECORDS records per channel are in memory, the
playback still running; then the subclass's quiesce scenario. The stimulus and the model cover
EPOCHS epochs per channel, so that after a deny the records of the later epochs can be
required too: the block runs on as before, nothing lost and no channel lost.

Helpers: the Q-Channel controller (QChanHost), per-channel READ of the channel context
(registers page, "Channels": READBACK RB0 state, RB1 epoch index of the open epoch, RB2/RB3 the
next read index), the check that the block ran on after a deny, and the check of an accepted
quiesce (channels parked at their epoch boundaries with every closed epoch's record in memory
and exposed, stopped with cause quiesce, bands stopped with cause quiesce)."""

from __future__ import annotations

from cocotb.triggers import ClockCycles, Timer

from env.pwr import pwr_regmap as pr
from env.pwr.qchan_host import QChanHost
from env.regs import regmap as rm
from env.top.top_track_base import TopTrackTestBase

CHAN_RUNNING = 2
CHAN_QUIESCED = 5
SETTLE_CYCLES = 64


class PwrTrackBase(TopTrackTestBase):
    CHANNELS = (0, 1, 2, 3)
    EPOCHS = 14
    FIRST_RECORDS = 4
    SEED = 7
    CODE_ERR_CHIPS = 0.1
    FREQ_ERR_HZ = 20.0
    WATCHDOG_CYCLES = 20_000_000

    def connect_phase(self):
        super().connect_phase()
        self.qch = QChanHost(self.dut, self.env.regs, self.tb_cfg.core_ps)

    @property
    def epoch_cycles(self) -> int:
        """Core cycles of one epoch at the test's clocks."""
        return self.epoch_samples * self.tb_cfg.rf_ps[0] // self.tb_cfg.core_ps

    async def core_cycles(self, n: int) -> None:
        await ClockCycles(self.dut.clk_core_o, n)

    async def start(self) -> dict:
        result = await self.run_tracking(keep_playing=True)
        self.tracks = result["tracks"]
        self.play = result["play"]
        return result

    def chan_mask(self) -> int:
        mask = 0
        for t in self.tracks:
            mask |= 1 << t.chan
        return mask

    def received(self) -> dict:
        return {t.chan: len(self.rec_sb.got[t.chan]) for t in self.tracks}

    async def read_context(self, chan: int) -> dict:
        await self.host.command(chan, rm.CHAN_OP_READ)
        rb = [await self.env.regs.read(rm.readback(k)) for k in range(4)]
        return {"state": rb[0] & 7, "epoch_idx": rb[1], "next_idx": rb[2] | (rb[3] & 0xFFFF) << 32}

    # ---- After a deny ----------------------------------------------------------------------
    async def check_ran_on(self, what: str) -> None:
        """Every record of the EPOCHS epochs arrives, bit-exact and in order (the scoreboard);
        every channel still running, band 0 running, no overrun event."""
        for t in self.tracks:
            self.rec_sb.required[t.chan] = self.EPOCHS
        epoch_ps = self.epoch_samples * self.tb_cfg.rf_ps[0]
        waited = 0
        while not self.rec_sb.complete():
            assert waited < (self.EPOCHS + 4) * epoch_ps, \
                f"{what}: records missing after the deny: {self.rec_sb.missing()}"
            await Timer(epoch_ps // 4, "ps")
            waited += epoch_ps // 4
        await self.ring_host.poll_once()
        self.rec_sb.final_check()
        for t in self.tracks:
            state = await self.host.chan_state(t.chan)
            assert state == CHAN_RUNNING, f"{what}: channel {t.chan} in state {state} after " \
                "the deny"
        band = await self.env.regs.read(rm.band_reg(0, rm.BAND_STATUS))
        assert band == rm.BAND_ST_RUNNING, f"{what}: BAND_STATUS {band:#x} after the deny"
        raw = await self.env.regs.read(rm.IRQ_RAW)
        assert not raw & rm.IRQ_CHAN_OVERRUN, f"{what}: IRQ_RAW {raw:#x}: a channel overran"
        self.report(f"{what}: block ran on after the deny, {self.EPOCHS} records per channel "
                    f"equal to the model")

    # ---- After an accept -------------------------------------------------------------------
    async def check_parked(self, before: dict, what: str, completing: set) -> None:
        """An accepted quiesce: while Q_STOPPED holds, band 0 stopped with cause quiesce (its
        enable kept), PWR_QSTOP naming exactly the running channels, no overrun event, nothing
        written after the accept; then, after the withdrawal (CHAN_CMD is refused while
        quiesced), each channel's context: ChanQuiesced (power control unit page, "Quiesce
        sequence": stopped with cause quiesce), stopped at an epoch boundary; a channel of
        `completing` (its slot granted before the request: an epoch in progress) after
        completing that epoch (at least one record more than before the request), any other
        with no record lost (a channel between slots is already at its boundary, and no slot
        that begins a new epoch is granted while draining);
        every closed epoch's record in memory and exposed (their number equals the epoch index
        the context holds, and the next read index is the model's first sample of that
        epoch)."""
        regs = self.env.regs
        wr = await regs.read(rm.reg(rm.RING_EPOCH, rm.WR))
        qstop = await regs.read(pr.qstop(0))
        assert qstop == self.chan_mask(), f"{what}: PWR_QSTOP[0] {qstop:#x}, expected " \
            f"{self.chan_mask():#x}"
        band = await regs.read(rm.band_reg(0, rm.BAND_STATUS))
        assert band == pr.BAND_ST_QUIESCE, f"{what}: BAND_STATUS {band:#x}, expected stopped " \
            "by a quiesce"
        ctrl = await regs.read(rm.band_reg(0, rm.BAND_CTRL))
        assert ctrl & 1, f"{what}: BAND_CTRL {ctrl:#x}: the enable was cleared"
        raw = await regs.read(rm.IRQ_RAW)
        assert not raw & rm.IRQ_CHAN_OVERRUN, f"{what}: IRQ_RAW {raw:#x}: overrun event"
        await self.core_cycles(self.epoch_cycles)
        assert self.qch.pins() == (0, 0), f"{what}: Q_STOPPED not held: {self.qch.pins()}"
        later = await regs.read(rm.reg(rm.RING_EPOCH, rm.WR))
        assert later == wr, f"{what}: RING_WR {wr} -> {later} after the accept"
        await self.ring_host.poll_once()
        got = self.received()
        await self.qch.withdraw()
        for t in self.tracks:
            ctx = await self.read_context(t.chan)
            n = got[t.chan]
            assert ctx["state"] == CHAN_QUIESCED, f"{what}: channel {t.chan} state " \
                f"{ctx['state']}, not ChanQuiesced"
            more = int(t.chan in completing)
            assert n >= before[t.chan] + more, f"{what}: channel {t.chan}: {n} records, " \
                f"{before[t.chan]} before the request" + \
                (": the epoch in progress was not completed" if more else "")
            assert ctx["epoch_idx"] == n, f"{what}: channel {t.chan} parked with epoch " \
                f"{ctx['epoch_idx']} open and {n} records in memory"
            want_next = t.epochs[n]["start_idx"] if n < len(t.epochs) else None
            assert ctx["next_idx"] == want_next, f"{what}: channel {t.chan} next read index " \
                f"{ctx['next_idx']}, the model's epoch {n} starts at {want_next}"
        self.report(f"{what}: channels parked with {got} records in memory, stopped with "
                    f"cause quiesce, band stopped with cause quiesce")
