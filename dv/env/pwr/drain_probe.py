"""Read-only probe of the drain terms at acg_pwr's inputs (power control unit page, "Quiesce
sequence", what "drained" means term by term: acquisition, parked lanes, lock unit, loop
engine, snapshot unit, register file, and the DMA's drained) and of the lanes' slot grants
(interfaces page, "Correlator lane": slot_grant of u_dut.gen_lane[l].u_lane), sampled at each
falling core-clock edge. The quiesce tests use it to time a request against an epoch's close:
at a slot grant the channel's epoch is being completed, and the terms are drained again a
number of cycles later that repeats from one epoch of the channel to the next. It drives
nothing."""

from __future__ import annotations

from cocotb.triggers import FallingEdge

from env.common.core_types import CoreTypes

TERMS = ("acq_idle_i", "snap_idle_i", "parked_i", "lock_idle_i", "loop_idle_i", "regs_idle_i")


class DrainProbe:
    """dut: the harness (u_dut.u_pwr, u_dut.gen_lane[l].u_lane, clk_core_o); cfg: the
    configuration dict."""

    def __init__(self, dut, cfg: dict):
        self.pwr = dut.u_dut.u_pwr
        self.clk = dut.clk_core_o
        self.lanes = [dut.u_dut.gen_lane[lane].u_lane for lane in range(cfg["num_lanes"])]
        self.types = CoreTypes(cfg)

    def drained(self) -> bool:
        return all(int(getattr(self.pwr, t).value) for t in TERMS)

    def dma_drained(self) -> bool:
        return bool(int(self.pwr.dma_drained_i.value))

    def granted(self) -> int | None:
        """The channel of a slot-grant handshake at this edge, if any."""
        for u in self.lanes:
            if int(u.slot_grant_valid_i.value) and int(u.slot_grant_ready_o.value):
                return int(self.types.slot_grant.unpack(int(u.slot_grant_i.value))["chan"])
        return None

    async def quiet(self, cycles: int, limit: int) -> None:
        """Until every term, the DMA's included, has been drained for `cycles` edges."""
        held = 0
        for _ in range(limit):
            await FallingEdge(self.clk)
            held = held + 1 if self.drained() and self.dma_drained() else 0
            if held >= cycles:
                return
        raise AssertionError(f"drain terms not drained for {cycles} cycles within {limit}")

    async def grant(self, limit: int, chans=None) -> int:
        """Until a slot grant (of one of chans, if given); its channel."""
        for _ in range(limit):
            await FallingEdge(self.clk)
            chan = self.granted()
            if chan is not None and (chans is None or chan in chans):
                return chan
        raise AssertionError(f"no slot grant within {limit} cycles")

    async def drain_after_grant(self, quiet: int, limit: int) -> tuple[int, int]:
        """From the next slot grant: (its channel, the edges until the drain terms other than
        the DMA's are drained for good, held for `quiet` edges; counted to the first of
        those)."""
        chan = await self.grant(limit)
        edge = 0
        rise = None
        held = 0
        while held < quiet:
            await FallingEdge(self.clk)
            edge += 1
            if self.drained():
                rise = edge if held == 0 else rise
                held += 1
            else:
                held = 0
            assert edge < limit, f"drain terms busy for {limit} cycles after a slot grant"
        return chan, rise
