"""acg_top snapshot capture (snapshot unit page; data formats page, "Snapshot record"; registers
page, "Snapshot capture (0x0D000)"), one case per run chosen by +case:

* absolute: a window of 2 full records and a short one at an odd absolute index inside the
  buffer (already written), read at the port's rate;
* strobe: the band at D = 2, FE_STATUS's capture cleared, a strobe-mode ARM with a negative
  offset, then a time-capture strobe; the start is ceil((C - T) / D) + offset from the captured
  port count C and the start tag T (the model's rule), C bracketed independently by the write
  index read just before and after the strobe;
* overtaken: a long window from the write index into a snapshot ring of two slots that the
  host does not free, so the unit is held until the writer has lapped what it holds; then the
  host frees the slots and the snapshot ends with SnapOverrun at the first overwritten group:
  its last record keeps its announced length with markers after the last delivered sample;
* overwritten: a window already below the overrun limit when armed: refused with
  SnapRefusedOld, no record; then a window just inside the limit is delivered;
* future: a window starting 3,000 samples ahead of the writer: `waiting` while the writer
  gets there, then every sample delivered.

Each case checks every beat of every record in the snapshot ring against the reference model
(acg_model.snap from the front-end model's band samples; for an early end the model is given
the end the design's last trailer reports, which the test bounds independently), SNAP_STATUS
(busy, waiting, sticky bits, code, sequence number), SNAP_FIRST, SNAP_DELIVERED, SNAP_INFO,
the snapshot ring's threshold event (IRQ_STATUS bit 10, irq_ring_o) and the unit's error event
(bit 6, irq_error_o) exactly for the statuses the page names. The band words are checked
against the front-end model by the band scoreboard throughout. The sequence number of the
first ARM after reset is taken as 1 (SNAP_STATUS[23:16] resets to 0 and holds the number of
the last ARM; "the next" after 0).
"""

import cocotb
import pyuvm
from cocotb.triggers import ClockCycles, Timer

from acg_model import snap as sm
import acg_model.params as mp
from env.regs import regmap as rm
from env.rf.rf_stimulus import composite_codes
from env.snap import snap_regmap as sr
from env.snap.snap_ring_host import SnapRingHost
from env.top.top_test_base import TopTestBase, fe_model_args

RING_BASE = 0x0080_0000
END_TIMEOUT_NS = 400_000
SETTLE_CYCLES = 16


@pyuvm.test()
class TopSnapTest(TopTestBase):
    """One snapshot case (+case) against the model."""

    WATCHDOG_CYCLES = 4_000_000

    def build_phase(self):
        super().build_phase()
        self.ring = SnapRingHost("snap_ring", self)

    def connect_phase(self):
        super().connect_phase()
        self.ring.regs = self.env.regs
        self.ring.mem = self.env.mem

    def report(self, text: str) -> None:
        self.logger.info(text)
        print(text, flush=True)

    # ---- Set-up ----------------------------------------------------------------------------
    @property
    def depth(self) -> int:
        return 8 * self.cfg["sbuf_words"] - mp.SBUF_GUARD_SAMPLES

    async def start_stream(self, n: int, decim: int) -> None:
        bits = self.cfg["port_sample_bits"]
        i_codes, q_codes = composite_codes(seed=77, n_samples=n, bits=2, port_bits=bits,
                                           n_sats=4)
        self.decim = mp.DECIM_FACTORS[decim]
        fe = fe_model_args(fmt=0, decim=decim, shift=9)
        result, self.play_task = await self.start_and_play(0, 0, fe, i_codes, q_codes,
                                                           wait_done=False)
        self.band_i = result.i
        self.band_q = result.q

    async def end_stream(self) -> None:
        """The rest of the block played and written (the band scoreboard wants every word)."""
        await self.play_task
        await self.drain()

    async def wr_idx(self) -> int:
        return await self.env.regs.read48(rm.band_reg(0, rm.WR_IDX_LO))

    async def wait_wr_idx(self, target: int, timeout_ns: float = 400_000) -> int:
        waited = 0
        while True:
            now = await self.wr_idx()
            if now >= target:
                return now
            assert waited < timeout_ns, f"WR_IDX {now} never reached {target}"
            await Timer(1000, "ns")
            waited += 1000

    # ---- Snapshot commands -----------------------------------------------------------------
    async def arm(self, length: int, start: int = 0, strobe: bool = False,
                  offset: int = 0) -> int:
        regs = self.env.regs
        await regs.write(sr.SNAP_CFG, sr.cfg_value(0, strobe))
        await regs.write(sr.SNAP_LEN, length)
        await regs.write(sr.SNAP_START_LO, start & 0xFFFFFFFF)
        await regs.write(sr.SNAP_START_HI, start >> 32)
        await regs.write(sr.SNAP_OFFSET, offset & 0xFFFFFFFF)
        await regs.write(sr.SNAP_CMD, sr.CMD_ARM)
        self.seq = (self.seq + 1) & sm.SEQ_MASK
        return self.seq

    async def wait_end(self) -> int:
        return await self.env.regs.poll(sr.SNAP_STATUS, sm.ST_BUSY, 0, END_TIMEOUT_NS, 500)

    async def collect(self, records_before: int) -> list[list[int]]:
        """The snapshot's records once its last record (trailer `last`) is exposed."""
        waited = 0
        while True:
            await self.ring.poll_once()
            mine = self.ring.beats()[records_before:]
            if mine and sm.decode_trailer(mine[-1][-1])["last"]:
                return mine
            assert waited < END_TIMEOUT_NS, f"snapshot ring: {len(mine)} records exposed, " \
                "no last record"
            await Timer(1000, "ns")
            waited += 1000

    async def clear_irq(self) -> None:
        await self.env.regs.write(rm.IRQ_STATUS, sr.IRQ_SNAP_ERROR | rm.IRQ_RING_SNAPSHOT)

    async def check_end(self, n0: int, length: int, end: sm.SnapEnd, seq: int,
                        records_before: int, what: str) -> list[list[int]]:
        """Status registers and every record of a snapshot that has ended."""
        regs = self.env.regs
        status = await self.wait_end()
        want = sm.status_after(self.status_before, end, seq)
        assert status == want, f"{what}: SNAP_STATUS {status:#x}, model {want:#x}"
        first = await regs.read48(sr.SNAP_FIRST_LO)
        assert first == n0, f"{what}: SNAP_FIRST {first}, model {n0}"
        delivered = length if end.delivered is None else end.delivered
        if end.status in sm.REFUSALS:
            delivered = 0
        got = await regs.read(sr.SNAP_DELIVERED)
        assert got == delivered, f"{what}: SNAP_DELIVERED {got}, model {delivered}"
        records = []
        if end.status not in sm.REFUSALS:
            records = await self.collect(records_before)
            expected = sm.snapshot_records(self.band_i, self.band_q, n0, length, band=0,
                                           seq=seq, comp_bits=self.cfg["sbuf_comp_bits"],
                                           end=end)
            self.compare(records, expected, what)
        else:
            await ClockCycles(self.dut.clk_core_o, 400)
            await self.ring.poll_once()
            extra = len(self.ring.beats()) - records_before
            assert extra == 0, f"{what}: {extra} records written for a refused snapshot"
        await ClockCycles(self.dut.clk_core_o, SETTLE_CYCLES)
        raw = await regs.read(rm.IRQ_RAW)
        want_err = sm.raises_error_event(end.status)
        assert bool(raw & sr.IRQ_SNAP_ERROR) == want_err, \
            f"{what}: IRQ_RAW {raw:#x}, snapshot error event expected {want_err}"
        assert int(self.dut.irq_error_o.value) == int(want_err), \
            f"{what}: irq_error_o {int(self.dut.irq_error_o.value)}"
        assert bool(raw & rm.IRQ_RING_SNAPSHOT) == bool(records), \
            f"{what}: IRQ_RAW {raw:#x} with {len(records)} records exposed"
        assert int(self.dut.irq_ring_o.value) == int(bool(records)), \
            f"{what}: irq_ring_o {int(self.dut.irq_ring_o.value)} with {len(records)} records"
        await self.clear_irq()
        self.status_before = status
        self.report(f"{what}: status {end.status}, {delivered} samples from {n0} in "
                    f"{len(records)} records equal to the model")
        return records

    def compare(self, got: list[list[int]], want: list[list[int]], what: str) -> None:
        assert len(got) == len(want), f"{what}: {len(got)} records, model {len(want)}"
        for r, (g, w) in enumerate(zip(got, want)):
            assert len(g) == len(w), f"{what}: record {r}: {len(g)} beats, model {len(w)}"
            for b, (gb, wb) in enumerate(zip(g, w)):
                if gb != wb:
                    kind = "header" if b == 0 else "trailer" if b == len(w) - 1 else "data"
                    raise AssertionError(f"{what}: record {r} beat {b} ({kind}): {gb:#034x}, "
                                         f"model {wb:#034x}")

    # ---- Run -------------------------------------------------------------------------------
    async def run_body(self):
        await self.check_identification()
        case = cocotb.plusargs.get("case", "absolute")
        self.seq = 0
        regs = self.env.regs
        status = await regs.read(sr.SNAP_STATUS)
        assert status == 0, f"SNAP_STATUS {status:#x} after reset"
        info = await regs.read(sr.SNAP_INFO)
        assert info == sr.info_value(self.cfg["sbuf_comp_bits"]), f"SNAP_INFO {info:#x}"
        self.status_before = 0
        size_code = 1 if case == "overtaken" else 6
        await self.ring.enable(RING_BASE, size_code, count=1)
        await regs.write(rm.IRQ_ENABLE, rm.IRQ_RING_SNAPSHOT | sr.IRQ_SNAP_ERROR)
        await getattr(self, f"case_{case}")()
        await ClockCycles(self.dut.clk_core_o, SETTLE_CYCLES)
        assert not (await regs.read(sr.SNAP_STATUS)) & sm.ST_BUSY

    async def case_absolute(self):
        await self.start_stream(16_000, decim=0)
        length = 2 * sm.REC_SAMPLES + 24
        now = await self.wait_wr_idx(length + 1200)
        n0 = now - length - 1000 + 3
        seq = await self.arm(length, n0)
        await self.check_end(n0, length, sm.SnapEnd(), seq, 0, "absolute window")
        await self.end_stream()

    async def case_strobe(self):
        await self.start_stream(24_000, decim=1)
        regs = self.env.regs
        await self.wait_wr_idx(2000)
        await regs.write(rm.fe_reg(0, rm.FE_STATUS), rm.FE_ST_CAPTURED)
        offset = -37
        length = 1024
        seq = await self.arm(length, strobe=True, offset=offset)
        await ClockCycles(self.dut.clk_core_o, 200)
        status = await regs.read(sr.SNAP_STATUS)
        assert status & (sm.ST_BUSY | sm.ST_WAITING) == sm.ST_BUSY | sm.ST_WAITING, \
            f"SNAP_STATUS {status:#x} while waiting for the strobe"
        before = await self.wr_idx()
        self.dut.time_capture_i.value = 1
        await Timer(8 * self.tb_cfg.rf_ps[0], "ps")
        self.dut.time_capture_i.value = 0
        after = await self.wr_idx()
        await self.wait_end()
        capture = await regs.read48(rm.fe_reg(0, rm.TIME_CAPTURE_LO))
        tag = await regs.read48(rm.fe_reg(0, rm.START_TAG_LO))
        d = self.decim
        assert tag + d * before <= capture <= tag + d * (after + 64), \
            f"TIME_CAPTURE {capture}: not within band samples {before} .. {after + 64} " \
            f"(start tag {tag}, D = {d})"
        n0 = sm.strobe_start(capture, tag, d, offset)
        assert n0 is not None
        await self.check_end(n0, length, sm.SnapEnd(), seq, 0, "strobe window")
        await self.end_stream()

    async def case_overtaken(self):
        await self.start_stream(44_000, decim=0)
        self.ring.hold = True
        length = 16 * sm.REC_SAMPLES
        n0 = await self.wait_wr_idx(512)
        seq = await self.arm(length, n0)
        # Two slots filled and not freed: the unit is held. Wait until the writer has lapped
        # everything the ring, its queue and the unit can hold, then free the slots.
        lapped = n0 + 4 * sm.REC_SAMPLES + self.depth + 2000
        await self.wait_wr_idx(lapped)
        status = await self.env.regs.read(sr.SNAP_STATUS)
        assert status & sm.ST_BUSY, f"SNAP_STATUS {status:#x}: the held snapshot ended"
        self.ring.hold = False
        await self.wait_end()
        records = await self.collect(0)
        trailer = sm.decode_trailer(records[-1][-1])
        delivered = trailer["total"]
        lost = n0 + delivered
        end_wr = await self.wr_idx()
        # Independent bounds on the end: at least the two ring slots were delivered, the end
        # lies on a group of the read port, and the writer had passed it by the depth.
        assert trailer["status"] == sm.SNAP_OVERRUN, f"last trailer {trailer}"
        assert 2 * sm.REC_SAMPLES <= delivered < length, f"{delivered} samples delivered"
        assert delivered % self.cfg["lane_samples"] == 0, f"{delivered} samples delivered"
        assert end_wr > lost + self.depth, f"first lost sample {lost}, WR_IDX {end_wr}"
        await self.check_end(n0, length, sm.SnapEnd(sm.SNAP_OVERRUN, delivered), seq, 0,
                             "overtaken window")
        await self.end_stream()

    async def case_overwritten(self):
        await self.start_stream(40_000, decim=0)
        now = await self.wait_wr_idx(self.depth + 4000)
        n0 = now - self.depth - 1500
        seq = await self.arm(2048, n0)
        await self.check_end(n0, 2048, sm.SnapEnd(sm.SNAP_REFUSED_OLD), seq, 0,
                             "overwritten window")
        now = await self.wr_idx()
        n0 = now - self.depth + 2500
        seq = await self.arm(sm.REC_SAMPLES, n0)
        await self.check_end(n0, sm.REC_SAMPLES, sm.SnapEnd(), seq, 0,
                             "window inside the limit")
        await self.end_stream()

    async def case_future(self):
        await self.start_stream(16_000, decim=0)
        now = await self.wait_wr_idx(1000)
        n0 = now + 3000
        length = 2 * sm.REC_SAMPLES
        seq = await self.arm(length, n0)
        await ClockCycles(self.dut.clk_core_o, 200)
        status = await self.env.regs.read(sr.SNAP_STATUS)
        assert status & (sm.ST_BUSY | sm.ST_WAITING) == sm.ST_BUSY | sm.ST_WAITING, \
            f"SNAP_STATUS {status:#x} while the window is in the future"
        await self.check_end(n0, length, sm.SnapEnd(), seq, 0, "future window")
        await self.end_stream()
