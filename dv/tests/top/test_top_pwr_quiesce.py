"""acg_top draining quiesce with running channels and pending records (power control unit
page, "Quiesce sequence"; integration page, "Q-Channel"; requirements corner case "a quiesce
arriving during an errored burst with records pending"), one case per run chosen by +case, on
the tracking scenario of PwrTrackBase (four channels, loops open, every epoch record compared
bit for bit with the model), the Q-Channel checker bound:

* drain: PWR_DRAIN_LIMIT four epochs; a request with the channels running and records
  pending: accepted once the drain has completed the open epochs, parked the lanes, flushed the
  records (with the epoch ring's threshold event, the only one possible: the ring's count is
  raised out of reach and its timeout cleared before the request) and received every B; then
  the channels are idle with cause quiesce (PWR_QSTOP), every closed epoch's record is in
  memory and exposed, the band is stopped with cause quiesce; after the withdrawal QACTIVE
  falls, and the band runs again at its next enable;
* deny_limit: PWR_DRAIN_LIMIT of 200 cycles: denied with DenyLimit, PWR_DRAIN_CYCLES the limit,
  and the block runs on: every record of the later epochs equal to the model, every channel
  running;
* deny_full: the epoch ring of 4 slots, the host stops freeing them: once the ring is full with
  records waiting the request is denied with DenyRingFull; the host frees the slots and every
  record arrives (none dropped);
* deny_error: the snapshot ring stopped on an error (a snapshot written into a window of the
  memory that answers SLVERR): denied at once (2 to 5 core cycles) with DenyRingError; the
  epoch records keep flowing;
* errored: the epoch ring's memory answers an error to one burst of a slot ahead of the writer;
  the request is raised as that burst's address is taken (+delay_bus: bus cycles after it; with
  +random the slot, the delay, SLVERR or DECERR and the coalescing count come from the seed):
  denied with DenyRingError; the errored ring stopped with its address and response logged
  and the error event; nothing lost: every exposed record equals the model's, in order, and
  once the channels are stopped, the records exposed plus RING_DROPPED equal the epochs the
  channels closed; the block ran on (the channels kept running until stopped); finally, with
  the error cleared, a second request is accepted with the band stopped by the quiesce.
"""

import random

import cocotb
import pyuvm
from cocotb.triggers import ClockCycles, RisingEdge
from cocotbext.axi import AxiResp

from env.pwr import pwr_regmap as pr
from env.pwr.pwr_track_base import PwrTrackBase
from env.regs import regmap as rm
from env.snap import snap_regmap as sr
from env.top.error_window import ErrorWindow
from env.top.top_track_base import RING_BASE

ANSWER_AT_ONCE = 5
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
        await self.check_parked(before, "drain")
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
        await regs.write(pr.PWR_DRAIN_LIMIT, limit)
        answer, cycles = await self.qch.request(limit + 64)
        assert answer == "denied", f"deny_limit: request {answer}"
        await self.qch.check_status(pr.PWR_DENIED, pr.DENY_LIMIT, pr.ST_DENIED, "deny_limit")
        drained = await regs.read(pr.PWR_DRAIN_CYCLES)
        assert limit <= drained <= limit + 2, f"deny_limit: PWR_DRAIN_CYCLES {drained}"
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
        await self.core_cycles(self.epoch_cycles // 2)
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

    async def case_errored(self):
        regs = self.env.regs
        r = rm.RING_EPOCH
        randomized = "random" in cocotb.plusargs
        rng = self.rng
        slot_bytes = rm.BEAT_BYTES * rm.epoch_slot_beats(self.cfg["num_fingers"])
        await self.ring_host.poll_once()
        exposed = await regs.read(rm.reg(r, rm.WR))
        ahead = rng.randint(3, 12) if randomized else 6
        delay = rng.randint(0, 80) if randomized else int(cocotb.plusargs.get("delay_bus", 0))
        resp = rng.choice((AxiResp.SLVERR, AxiResp.DECERR)) if randomized else AxiResp.SLVERR
        if randomized:
            await regs.write(rm.reg(r, rm.CTRL), rm.ctrl_value(9, rng.randint(1, 8)))
        slot = (exposed + ahead) % (1 << 9)
        base = RING_BASE + slot * slot_bytes
        self.env.mem.add_error_window(ErrorWindow(base, slot_bytes, resp=resp, reads=False,
                                                  count=1))
        self.report(f"errored: slot {slot} (address {base:#x}) answers {resp.name}; request "
                    f"{delay} bus cycles after its burst's address")
        burst = await self.wait_aw(base, slot_bytes)
        await ClockCycles(self.dut.clk_bus_o, delay)
        answer, cycles = await self.qch.request(self.limit_cycles)
        assert answer == "denied", f"errored: request {answer}"
        await self.qch.check_status(pr.PWR_DENIED, pr.DENY_RING_ERROR, pr.ST_DENIED, "errored")
        await self.qch.withdraw()
        status = await regs.read(rm.reg(r, rm.STATUS))
        assert status & rm.STATUS_ERR_STOP, f"errored: RING_STATUS {status:#x}"
        err_addr = await regs.read48(rm.reg(r, rm.ERR_ADDR_LO))
        assert err_addr == burst, f"errored: RING_ERR_ADDR {err_addr:#x}, the burst that " \
            f"answered {resp.name} starts at {burst:#x}"
        err_resp = await regs.read(rm.reg(r, rm.ERR_RESP))
        assert err_resp == rm.ERR_RESP_VALID | int(resp), f"errored: RING_ERR_RESP {err_resp:#x}"
        raw = await regs.read(rm.IRQ_RAW)
        assert raw & rm.IRQ_DMA_ERROR, f"errored: IRQ_RAW {raw:#x}: no DMA error event"
        # The block ran on: the channels keep running and closing epochs.
        first = {t.chan: (await self.read_context(t.chan))["epoch_idx"] for t in self.tracks}
        await self.core_cycles(2 * self.epoch_cycles)
        for t in self.tracks:
            ctx = await self.read_context(t.chan)
            assert ctx["state"] == 2 and ctx["epoch_idx"] > first[t.chan], \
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
        wr = await regs.read(rm.reg(r, rm.WR))
        await regs.write(rm.reg(r, rm.CTRL), rm.ctrl_value(9, 1, False))
        await regs.poll(rm.reg(r, rm.STATUS), rm.STATUS_RUNNING, 0, timeout_ns=100_000)
        await self.core_cycles(16)
        dropped = await regs.read(rm.reg(r, rm.DROPPED))
        got = sum(self.received().values())
        assert got == wr, f"errored: {got} records read, RING_WR {wr}"
        assert wr + dropped == closed, f"errored: {wr} exposed + {dropped} dropped, " \
            f"{closed} epochs closed by the channels"
        self.report(f"errored: denied {cycles} core cycles after the request; {wr} records "
                    f"exposed (equal to the model) + {dropped} dropped = {closed} epochs closed")
        # With the error cleared and the channels stopped, a request is accepted.
        await regs.write(rm.reg(r, rm.STATUS), rm.STATUS_ERR_STOP)
        await self.core_cycles(16)
        answer, cycles = await self.qch.request(self.limit_cycles)
        assert answer == "accepted", f"errored: second request {answer}"
        band = await regs.read(rm.band_reg(0, rm.BAND_STATUS))
        assert band == pr.BAND_ST_QUIESCE, f"errored: BAND_STATUS {band:#x} after the accept"
        await self.qch.withdraw()

    async def wait_aw(self, base: int, size: int) -> int:
        """Until the AW handshake of a burst that touches [base, base + size); its address."""
        dut = self.dut
        waited = 0
        limit = 20 * self.epoch_cycles
        while True:
            await RisingEdge(dut.clk_bus_o)
            waited += 1
            if int(dut.m_axi_awvalid_o.value) and int(dut.m_axi_awready_i.value):
                addr = int(dut.m_axi_awaddr_o.value)
                length = (int(dut.m_axi_awlen_o.value) + 1) * rm.BEAT_BYTES
                if addr < base + size and base < addr + length:
                    return addr
            assert waited < limit, f"no burst to {base:#x} within {limit} bus cycles"

