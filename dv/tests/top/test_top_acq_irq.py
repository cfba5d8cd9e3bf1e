"""acg_top: the acquisition error interrupt and ACQ_HEAD refused while quiesced (registers
page, "Identification and interrupts" bit 5 and "Quiesced"; acquisition unit page, "Job
queue"), at the nominal clocks, with the Q-Channel checker bound.

Read errors: the descriptor ring in system memory with two descriptors published; the read of
the first answers SLVERR (first round) or DECERR (second round). The queue stops: ACQ_STATUS
shows the stop and not running, ACQ_ERR_ADDR and ACQ_ERR_RESP are the model's
(acg_model.acq.run_queue on the same memory: the failing slot's address, the response with
the valid bit), the second descriptor is not fetched and ACQ_TAIL is the model's (the failed
read leaves it at the failing slot), the ReadError job-done record (tag 0,
channel 0xFFFF, every other field 0) reaches the correlation-map ring and equals the model's;
IRQ_RAW and IRQ_STATUS bit 5 and irq_error_o rise (with the enable) and fall with the W1C and
stay low (one event per stop); ACQ_JOBS_DONE and the job-done interrupt (bit 16, irq_job_done_o)
follow the record. After the clear and a new enable a refused descriptor (rate 3, BadRate) runs
to its record: the queue works again.

Quiesced: with the block idle and the queue enabled, a quiesce is accepted (Q_STOPPED); an
ACQ_HEAD write that would publish a placed descriptor and an ACQ_CTRL write with enable set
answer SLVERR and change nothing (ACQ_HEAD, ACQ_TAIL, ACQ_STATUS, ACQ_CTRL, ACQ_JOBS_DONE, no
record, no interrupt), QACTIVE rises after the refused write and QACCEPTn stays low; other
acquisition writes (ACQ_HO_POOL, a template word) are executed. After the exit (Q_RUN) the
same ACQ_HEAD write is accepted and the descriptor runs to the model's record."""

import pyuvm
from cocotb.triggers import ClockCycles, Timer
from cocotbext.axi import AxiResp

from acg_model import acq as macq
from acg_model import acq_records as mrec
from acg_model.acq_desc import encode_descriptor

from env.regs import regmap as rm
from env.acq import acq_regmap as arm
from env.top.error_window import ErrorWindow
from env.top.map_ring_host import MapRingHost
from env.regs.regs_bus import OKAY, SLVERR
from env.regs.regs_test_base import RegsTestBase
from env.top.top_acq_host import TopAcqHost

DESC_BASE = 0x0010_0000
DESC_LOG2 = 3
MAP_BASE = 0x0020_0000
MAP_SIZE_CODE = 4
SETTLE_CYCLES = 16
WAIT_NS = 200_000
QCHAN_NS = 2_000
RESPS = {AxiResp.SLVERR: arm.RESP_SLVERR, AxiResp.DECERR: arm.RESP_DECERR}


@pyuvm.test()
class TopAcqIrqTest(RegsTestBase):
    WATCHDOG_CYCLES = 3_000_000

    def build_phase(self):
        super().build_phase()
        pyuvm.ConfigDB().set(None, "*", "dma_cfg", self.cfg)
        self.map_host = MapRingHost("map_host", self)

    def connect_phase(self):
        super().connect_phase()
        self.map_host.regs = self.env.regs
        self.map_host.mem = self.env.mem
        self.acq = TopAcqHost(self.env.regs, self.env.mem)
        self.acq_cfg = macq.acq_cfg(self.cfg_name)
        self.model_mem = macq.SparseMemory()

    async def run_body(self):
        regs = self.env.regs
        await regs.write(rm.IRQ_ENABLE, rm.IRQ_ACQ_ERROR | rm.IRQ_JOB_DONE)
        await self.acq.enable_map_ring(MAP_BASE, MAP_SIZE_CODE)
        self.map_host.attach(MAP_BASE, MAP_SIZE_CODE)
        self.jobs = 0
        self.refused = 0
        for resp in (AxiResp.SLVERR, AxiResp.DECERR):
            await self.read_error_round(resp)
        await self.refused_job("after the read errors", tag=0x21)
        await self.quiesced_head()

    # ---- Jobs --------------------------------------------------------------------------------
    def refused_desc(self, tag: int):
        """A descriptor the checks refuse (rate 3: BadRate): its record needs no samples."""
        return macq.Descriptor(tag=tag, rate=3, ncoh=1, ncnc=1, phase_count=1)

    def place(self, desc) -> int:
        index = self.acq.place(desc)
        self.model_mem.write(self.acq.base + (index % self.acq.size) * macq.DESC_BYTES,
                             encode_descriptor(desc))
        return index

    async def enable(self) -> None:
        """A disable, then an enable (HEAD and TAIL from 0)."""
        await self.env.regs.write(arm.CTRL, 0)
        await self.acq.enable_queue(DESC_BASE, DESC_LOG2)

    async def wait_records(self, count: int) -> list:
        waited = 0
        while len(self.map_host.job_records()) < count:
            await Timer(1, "us")
            waited += 1000
            assert waited < WAIT_NS, f"{count} job-done records expected, " \
                f"{len(self.map_host.job_records())} arrived"
        await Timer(2, "us")
        await self.map_host.poll_once()
        return self.map_host.job_records()

    def model_queue(self, heads) -> macq.AcqQueue:
        """The model's queue from the enable: HEAD written as heads gives."""
        return macq.run_queue(self.acq_cfg, DESC_BASE, DESC_LOG2, self.model_mem,
                              [(0, h) for h in heads])

    def compare(self, got: list, want: list, what: str) -> None:
        mask = mrec.JOB_DONE_MASK
        if [g & m for g, m in zip(got, mask)] != [w & m for w, m in zip(want, mask)]:
            g, w = mrec.decode_job_done(got), mrec.decode_job_done(want)
            raise AssertionError(f"{what}: job-done record {g}, the model gives {w}")

    async def irq(self) -> tuple[int, int]:
        return await self.env.regs.read(rm.IRQ_RAW), await self.env.regs.read(rm.IRQ_STATUS)

    async def clear_irq(self, bits: int) -> None:
        await self.env.regs.write(rm.IRQ_STATUS, bits)
        await ClockCycles(self.dut.clk_core_o, SETTLE_CYCLES)

    # ---- Read errors -------------------------------------------------------------------------
    async def read_error_round(self, resp: int) -> None:
        regs = self.env.regs
        what = f"{'SLVERR' if resp == AxiResp.SLVERR else 'DECERR'} on a descriptor read"
        await self.enable()
        self.model_mem = macq.SparseMemory()
        tags = (0x11, 0x12)
        slots = [self.place(self.refused_desc(t)) for t in tags]
        bad = DESC_BASE + (slots[0] % self.acq.size) * macq.DESC_BYTES
        self.env.mem.add_error_window(ErrorWindow(bad, macq.DESC_BYTES, resp=resp,
                                                  writes=False, reads=True, count=1))
        self.model_mem.add_error(bad, bad + macq.DESC_BYTES, RESPS[resp])
        model = self.model_queue([self.acq.head])
        assert model.stopped and len(model.records) == 1, \
            f"{what}: the model's queue gives {len(model.records)} records (stopped " \
            f"{model.stopped})"
        raw0, _ = await self.irq()
        self.check(not raw0 & rm.IRQ_ACQ_ERROR, f"{what}: IRQ_RAW {raw0:#x} before the error")
        await self.acq.publish()
        got = await self.wait_records(self.jobs + 1)
        self.jobs += 1
        self.compare(got[-1], model.records[0], what)
        await ClockCycles(self.dut.clk_core_o, 200)
        status = await regs.read(arm.STATUS)
        self.check(status & arm.STATUS_READ_ERROR and not status & arm.STATUS_RUNNING,
                   f"{what}: ACQ_STATUS {status:#x} (stopped on a read error, not running)")
        # A failed read leaves ACQ_TAIL at the failing descriptor: TAIL one past it would
        # count a descriptor never copied into the queue.
        tail = await regs.read(arm.TAIL)
        self.check(tail == model.tail, f"{what}: ACQ_TAIL {tail}, the model gives "
                   f"{model.tail} (the failing slot is {slots[0]})")
        addr = await regs.read(arm.ERR_ADDR_LO) | (await regs.read(arm.ERR_ADDR_HI) << 32)
        self.check(addr == model.err_addr, f"{what}: ACQ_ERR_ADDR {addr:#x}, the failing read "
                   f"was at {model.err_addr:#x}")
        err = await regs.read(arm.ERR_RESP)
        self.check(err == arm.ERR_RESP_VALID | model.err_resp,
                   f"{what}: ACQ_ERR_RESP {err:#x}, {arm.ERR_RESP_VALID | model.err_resp:#x} "
                   f"expected")
        self.check(len(self.map_host.job_records()) == self.jobs,
                   f"{what}: {len(self.map_host.job_records())} records, the second descriptor "
                   f"must not run")
        raw, irq_status = await self.irq()
        self.check(raw & rm.IRQ_ACQ_ERROR and irq_status & rm.IRQ_ACQ_ERROR,
                   f"{what}: IRQ_RAW {raw:#x}, IRQ_STATUS {irq_status:#x} (bit 5 expected)")
        self.check(raw & rm.IRQ_JOB_DONE, f"{what}: IRQ_RAW {raw:#x}: no job-done event for "
                   f"the ReadError record")
        self.check(self.env.irq.level("irq_error") == 1, f"{what}: irq_error_o low")
        self.check(self.env.irq.level("irq_job_done") == 1, f"{what}: irq_job_done_o low")
        done = await regs.read(arm.JOBS_DONE)
        self.check(done == self.jobs, f"{what}: ACQ_JOBS_DONE {done}, {self.jobs} job-done "
                   f"records since the reset")
        # The enable masks the pin, not the raw bit; the W1C clears both.
        await regs.write(rm.IRQ_ENABLE, rm.IRQ_JOB_DONE)
        await ClockCycles(self.dut.clk_core_o, SETTLE_CYCLES)
        raw, irq_status = await self.irq()
        self.check(raw & rm.IRQ_ACQ_ERROR and not irq_status & rm.IRQ_ACQ_ERROR and
                   self.env.irq.level("irq_error") == 0,
                   f"{what}: bit 5 disabled: IRQ_RAW {raw:#x}, IRQ_STATUS {irq_status:#x}, "
                   f"irq_error_o {self.env.irq.level('irq_error')}")
        await regs.write(rm.IRQ_ENABLE, rm.IRQ_ACQ_ERROR | rm.IRQ_JOB_DONE)
        await self.clear_irq(rm.IRQ_ACQ_ERROR | rm.IRQ_JOB_DONE)
        await ClockCycles(self.dut.clk_core_o, 500)
        raw, irq_status = await self.irq()
        self.check(not raw & (rm.IRQ_ACQ_ERROR | rm.IRQ_JOB_DONE) and not irq_status,
                   f"{what}: after the W1C IRQ_RAW {raw:#x}, IRQ_STATUS {irq_status:#x} (one "
                   f"event per stop)")
        self.check(self.env.irq.level("irq_error") == 0 and
                   self.env.irq.level("irq_job_done") == 0, f"{what}: pins high after the W1C")
        # Clear the stop; the queue stays stopped until it is enabled again.
        await regs.write(arm.STATUS, arm.STATUS_READ_ERROR)
        status = await regs.read(arm.STATUS)
        self.check(not status & arm.STATUS_READ_ERROR, f"{what}: ACQ_STATUS {status:#x} after "
                   f"the W1C")
        self.report(f"acq irq: {what}: stopped at {addr:#x}, ACQ_ERR_RESP {err:#x}, ReadError "
                    f"record, IRQ bit 5 raised and cleared")

    async def refused_job(self, what: str, tag: int) -> None:
        """Enable, one refused descriptor, its record and counters."""
        await self.enable()
        self.model_mem = macq.SparseMemory()
        self.place(self.refused_desc(tag))
        model = self.model_queue([self.acq.head])
        await self.acq.publish()
        got = await self.wait_records(self.jobs + 1)
        self.jobs += 1
        self.compare(got[-1], model.records[0], what)
        self.refused += 1
        refused = await self.env.regs.read(arm.JOBS_REFUSED)
        self.check(refused == self.refused, f"{what}: ACQ_JOBS_REFUSED {refused}, "
                   f"{self.refused} descriptors refused since the reset")
        raw, _ = await self.irq()
        self.check(raw & rm.IRQ_JOB_DONE and not raw & rm.IRQ_ACQ_ERROR,
                   f"{what}: IRQ_RAW {raw:#x} (job done only)")
        await self.clear_irq(rm.IRQ_JOB_DONE)

    # ---- Quiesced ----------------------------------------------------------------------------
    async def acq_snapshot(self) -> dict:
        names = {"ACQ_CTRL": arm.CTRL, "ACQ_STATUS": arm.STATUS, "ACQ_HEAD": arm.HEAD,
                 "ACQ_TAIL": arm.TAIL, "ACQ_JOBS_DONE": arm.JOBS_DONE,
                 "ACQ_JOBS_REFUSED": arm.JOBS_REFUSED, "ACQ_LAST": arm.LAST,
                 "IRQ_RAW": rm.IRQ_RAW}
        return {n: await self.expect_read(a, OKAY, n) for n, a in names.items()}

    async def quiesced_head(self) -> None:
        what = "Q_STOPPED"
        await self.enable()
        self.model_mem = macq.SparseMemory()
        self.place(self.refused_desc(0x31))
        model = self.model_queue([self.acq.head])
        await ClockCycles(self.dut.clk_core_o, SETTLE_CYCLES)
        self.check(not self.env.qchan.active(), f"{what}: QACTIVE high before the request")
        answer = await self.env.qchan.request(QCHAN_NS)
        assert answer == "accepted", f"quiesce request with the block idle: {answer}"
        before = await self.acq_snapshot()
        await self.expect_write(arm.HEAD, self.acq.head, SLVERR, f"{what}: ACQ_HEAD")
        await ClockCycles(self.dut.clk_core_o, SETTLE_CYCLES)
        self.check(self.env.qchan.active(), f"{what}: QACTIVE low after the refused ACQ_HEAD")
        await self.expect_write(arm.CTRL, arm.CTRL_ENABLE, SLVERR, f"{what}: ACQ_CTRL enable")
        for addr, value, name in ((arm.ho_pool(0), 0x5, "ACQ_HO_POOL[0]"),
                                  (arm.template(1, 0), 0x11, "ACQ_TEMPLATE[1][0]")):
            await self.expect_write(addr, value, OKAY, f"{what}: {name}")
            got = await self.expect_read(addr, OKAY, name)
            self.check(got == value, f"{what}: {name} reads {got:#x}, wrote {value:#x}")
        await ClockCycles(self.dut.clk_core_o, 2000)
        after = await self.acq_snapshot()
        for name, value in before.items():
            self.check(after[name] == value, f"{what}: {name} {value:#x} -> {after[name]:#x} "
                       f"after the refused writes")
        await self.map_host.poll_once()
        self.check(len(self.map_host.job_records()) == self.jobs,
                   f"{what}: a record after the refused ACQ_HEAD")
        self.check(int(self.dut.qaccept_no.value) == 0 and int(self.dut.qdeny_o.value) == 0,
                   f"{what}: Q_STOPPED left")
        await self.env.qchan.release(QCHAN_NS)
        await self.expect_write(arm.ho_pool(0), 0, OKAY, "ACQ_HO_POOL[0]")
        await self.expect_write(arm.template(1, 0), 0, OKAY, "ACQ_TEMPLATE[1][0]")
        await ClockCycles(self.dut.clk_core_o, SETTLE_CYCLES)
        self.check(not self.env.qchan.active(), "QACTIVE high after Q_EXIT with nothing running")
        await self.expect_write(arm.HEAD, self.acq.head, OKAY, "Q_RUN: ACQ_HEAD")
        got = await self.wait_records(self.jobs + 1)
        self.jobs += 1
        self.compare(got[-1], model.records[0], "Q_RUN: the descriptor published after the exit")
        self.refused += 1
        refused = await self.env.regs.read(arm.JOBS_REFUSED)
        self.check(refused == self.refused, f"Q_RUN: ACQ_JOBS_REFUSED {refused}, "
                   f"{self.refused} expected")
        tail = await self.env.regs.read(arm.TAIL)
        self.check(tail == model.tail, f"Q_RUN: ACQ_TAIL {tail}, the model gives {model.tail}")
        self.report("acq irq: ACQ_HEAD and ACQ_CTRL enable refused in Q_STOPPED, nothing "
                    "changed; ACQ_HEAD accepted after the exit")
