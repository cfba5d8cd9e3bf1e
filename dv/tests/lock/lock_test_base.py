"""Base test of the lock unit's harness acg_tb_lock (dv/tb/lock/): the environment, reset,
register programming through the window (every answer checked against the register model),
epoch sending through the driver's sequencer, waiting, and the end-of-test checks against the
model (LockScoreboard)."""

from __future__ import annotations

import random

import cocotb
import pyuvm
from cocotb.triggers import FallingEdge, Timer

from acg_model import lock
from env.lane.lane_cfg import CORE_PERIOD_PS, config_of
from env.lane.lane_structs import check_widths
from env.lock.lock_env import LockEnv
from env.lock.lock_epoch_seq import LockEpochSeq, interleave
from env.lock.lock_signal import LockSignal, fingers_for
from env.lock.lock_structs import REG_REQ, REG_RSP, LockTypes

SIGMA = 4000.0            # accumulator noise per component of the test signals
FS_HZ = 4.092e6           # band sample rate of the test channels


class LockTestBase(pyuvm.uvm_test):
    """Subclasses write run_phase: await self.start(), program, send, check, self.final()."""

    SEED = 1
    MAX_CYCLES = 20_000_000
    GAP_PCT = 0
    OUT_STALL_PCT = 0

    def build_phase(self):
        self.dut = cocotb.top
        self.cfg = config_of(self.dut)
        self.cfg_name = self.cfg["name"]
        self.types = LockTypes(self.cfg)
        self.NL = self.cfg["num_lanes"]
        self.NC = self.cfg["num_channels"]
        self.NF = self.cfg["num_fingers"]
        self.rng = random.Random(self.SEED)
        cdb = pyuvm.ConfigDB()
        cdb.set(None, "*", "dut", self.dut)
        cdb.set(None, "*", "types", self.types)
        cdb.set(None, "*", "period_ps", CORE_PERIOD_PS)
        self.env = LockEnv("env", self)
        self.model = lock.LockUnit(self.cfg_name)
        self.regs_model = lock.LockRegs(self.model)

    def connect_phase(self):
        self.env.sb.model = self.model
        self.env.regs.model = self.regs_model
        self.regs = self.env.regs
        self.sb = self.env.sb

    async def start(self):
        """Reset from time 0 (the flops start from random values) and release the queues."""
        dut = self.dut
        check_widths([(dut.push_data_i, self.types.epoch_out), (dut.reg_req_i, REG_REQ),
                      (dut.reg_rsp_o, REG_RSP), (dut.out_data_o, self.types.lock_epoch)])
        dut.watchdog_cycles_i.value = self.MAX_CYCLES
        dut.gap_pct_i.value = self.GAP_PCT
        dut.out_stall_pct_i.value = self.OUT_STALL_PCT
        dut.rst_ni.value = 0
        await Timer(5 * CORE_PERIOD_PS, "ps")
        await FallingEdge(dut.clk)
        dut.rst_ni.value = 1
        await FallingEdge(dut.clk)
        self.env.driver.release(True)

    def now(self) -> int:
        return int(self.dut.cycle_o.value)

    def latency(self) -> int:
        """LockLatency of the unit's package (the unit page's constant)."""
        return int(self.dut.lock_latency_o.value)

    # ---- registers -----------------------------------------------------------------------------
    async def wait_cmd(self, limit=None):
        """Poll LOCK_CMD_STATUS until busy clears; returns the status word."""
        limit = limit or 4 * (self.latency() + 4) + 64
        start = self.now()
        while True:
            status, err = await self.regs.access(lock.REG_LOCK_CMD_STATUS, False)
            assert not err, "LOCK_CMD_STATUS read refused"
            if not status & lock.STATUS_BUSY:
                return status
            assert self.now() - start <= limit, \
                f"LOCK_CMD_STATUS busy for more than {limit} cycles"

    async def command(self, word):
        """LOCK_CMD write, then the command's end; the status must equal the model's."""
        _, err = await self.regs.access(lock.REG_LOCK_CMD, True, word)
        assert not err, f"LOCK_CMD write {word:#x} answered SLVERR"
        # The model runs the epochs taken so far first (the command's channel has none in
        # flight in these tests; the others do not depend on it).
        self.check()
        self.regs_model.access(lock.REG_LOCK_CMD, True, word)
        status = await self.wait_cmd()
        want = self.regs_model.status
        assert status == want, f"LOCK_CMD {word:#x}: status {status:#x}, specification {want:#x}"
        return status

    async def program(self, chan, **prm):
        """Staging registers of the parameters, then WRITE of the channel."""
        words = lock.encode_staging(prm)
        for off in lock.STAGING:
            await self.regs.checked(off, True, words[off])
        await self.command(lock.CMD_WRITE << 8 | chan)

    async def set_global(self, off, value):
        """A global parameter, written while the unit is idle (the page's rule)."""
        assert int(self.dut.idle_o.value), "global parameter written while the unit is busy"
        await self.regs.checked(off, True, value)

    def params(self, sig: LockSignal | None = None, **prm) -> dict:
        """Channel parameters for a test signal: enabled, prompt finger 1, the page's prompt
        shift for SIGMA, 1 ms epochs, symbol timing from the code aligned to the signal's bits."""
        p = dict(enable=1, fl_en=0, fl_auto=0, mode=2, fp=1, ps=lock.prompt_shift_for(SIGMA),
                 win=20, sym_len=20, sym_ofs=0, cn0_ofs=lock.cn0_ofs_for(1e-3), corr=0)
        if sig is not None:
            p["sym_ofs"] = (sig.bit_epochs - sig.bit_offset) % sig.bit_epochs
        p.update(prm)
        return p

    def signal(self, n, **kw) -> LockSignal:
        kw.setdefault("sigma", SIGMA)
        kw.setdefault("offsets", fingers_for(self.NF))
        kw.setdefault("seed", self.rng.randrange(1 << 30))
        return LockSignal(n, **kw)

    def prompt_epochs(self, chan, prompts, *, fp=1, ps=0, gen=0, idx_base=0):
        """Epochs whose finger fp holds the accumulators (I, Q) of prompts scaled by 2^ps
        (the other fingers hold unrelated values)."""
        out = []
        for n, (i, q) in enumerate(prompts):
            acc_i = [self.rng.randrange(-(1 << 20), 1 << 20) for _ in range(self.NF)]
            acc_q = [self.rng.randrange(-(1 << 20), 1 << 20) for _ in range(self.NF)]
            acc_i[fp] = max(-(1 << 31), min((1 << 31) - 1, i << ps))
            acc_q[fp] = max(-(1 << 31), min((1 << 31) - 1, q << ps))
            idx = idx_base + n
            out.append({"chan": chan, "band": 0, "gen": gen, "epoch_idx": idx & 0xFFFF_FFFF,
                        "start_idx": 4092 * idx + 77, "end_idx": 4092 * (idx + 1) + 77,
                        "flags": 0, "code_chip": 0, "code_frac": 0, "carr_phase": 0,
                        "carr_cycles": 0, "code_rate": 0x4000_0000, "carr_rate": 0,
                        "acc_i": acc_i, "acc_q": acc_q})
        return out

    # ---- traffic -------------------------------------------------------------------------------
    async def send(self, epochs, wait=True, max_cycles=None):
        """Send the epochs (in order); with wait, until each has its output, then check."""
        seq = LockEpochSeq("epochs", epochs)
        await seq.start(self.env.seqr)
        if wait:
            await self.drain(max_cycles)

    async def send_channels(self, streams, **kw):
        """Several channels' epoch lists, one epoch of each in turn."""
        await self.send(interleave(*streams), **kw)

    async def wait_count(self, signal, value, max_cycles=None):
        limit = max_cycles or 400 + 64 * max(1, value - int(signal.value))
        start = self.now()
        while int(signal.value) < value:
            await Timer(64 * CORE_PERIOD_PS, "ps")
            assert self.now() - start < limit, \
                f"{signal._name} at {int(signal.value)}, not {value} after {limit} cycles"
        await FallingEdge(self.dut.clk)

    async def drain(self, max_cycles=None):
        """Wait until every epoch queued has its output, then check everything so far."""
        await self.wait_count(self.dut.out_count_o, int(self.dut.queued_o.value), max_cycles)
        for _ in range(20):
            await FallingEdge(self.dut.clk)
        self.check()

    def check(self):
        self.env.monitor.poll()
        self.sb.check()

    def outputs(self, chan):
        """[(epoch, lock)] the design gave for the channel, in order (checked so far)."""
        return self.sb.outputs[chan]

    def final(self):
        self.env.monitor.poll()
        self.sb.final()
        assert self.sb.checked > 0, "no output checked"
        self.logger.info(f"{self.sb.checked} outputs bit-exact against the model; "
                         f"{len(self.regs.log)} register accesses")

    async def reset_pulse(self, cycles=3):
        """Assert reset now (the harness queues and the unit); the epochs taken and not yet
        out are forgotten, the model returns to its reset state."""
        dut = self.dut
        self.check()
        await FallingEdge(dut.clk)
        dut.rst_ni.value = 0
        self.env.driver.release(False)
        for _ in range(cycles):
            await FallingEdge(dut.clk)
        self.env.monitor.poll()    # what the harness logged up to the reset (after the check)
        self.sb.forget()
        self.model.reset()
        self.regs_model.reset()
        dut.rst_ni.value = 1
        await FallingEdge(dut.clk)
        self.env.driver.release(True)

    def report(self, line: str) -> None:
        self.logger.info(line)
