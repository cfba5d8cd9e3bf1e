"""Base of the results-DMA unit tests (harness dv/tb/dma/acg_tb_dma.sv).

Reset from a random initial state, ring set-up through the ring registers, waiting helpers,
and the end-of-test checks: every input drained, every record offered exposed and matched by
the host, no burst without its response, DROPPED as the host counted it, the design idle, and
no byte of memory changed outside the bursts. Subclasses set SEED and WATCHDOG_CYCLES and write
run_body(). The memory is the one +axi_mem=<profile> names (default "plain", the cooperative
AxiRam; agents/axi_mem/axi_mem_cfg.py), unless the test fixes MEM_PROFILE or MEM_CFG.

Memory map of the tests (1 MiB, addresses aliased modulo its size so that ring bases can carry
any value in address bits 39..20): epoch ring at 0x10000, correlation-map ring at 0x40000,
snapshot ring at 0x80000, read-client descriptors at 0xC0000.
"""

from __future__ import annotations

import logging
import random

import cocotb
import pyuvm
from cocotb.triggers import ClockCycles, FallingEdge, Timer

import acg_model.params as mp

from agents.axi_mem import axi_mem_cfg
from env.dma import dma_records as recs
from env.regs import regmap as rm
from env.dma import dma_types as dt
from env.dma.dma_env import DmaEnv
from env.common.reset_edge import assert_resets

MEM_SIZE = 1 << 20
RING_OFFSETS = (0x10000, 0x40000, 0x80000)
DESC_OFFSET = 0xC0000
# Address bits above the memory size, different per ring, so that a wrong upper address bit
# shows up as an address mismatch on AW.
RING_HIGH = (0xA5_3C00_0000, 0x3C_A500_0000, 0x01_0F00_0000)

logging.getLogger("cocotb.acg_tb_dma").setLevel(logging.WARNING)


class DmaTestBase(pyuvm.uvm_test):
    SEED = 1
    WATCHDOG_CYCLES = 400_000   # core cycles
    DRAIN_CYCLES = 60_000
    MEM_PROFILE = None          # a profile name the test needs, else the plusarg's
    MEM_CFG = None              # or a whole AxiMemCfg

    def mem_cfg(self):
        if self.MEM_CFG is not None:
            return self.MEM_CFG
        name = self.MEM_PROFILE or cocotb.plusargs.get("axi_mem", "plain")
        return axi_mem_cfg.profile(name)

    def build_phase(self):
        self.dut = cocotb.top
        name = cocotb.plusargs.get("acg_cfg")
        if name is None:
            name = "handset" if int(self.dut.num_fingers_o.value) == 8 else "wearable"
        self.cfg_name = name
        self.cfg = dict(mp.CONFIGS[name])
        self.core_ps = int(cocotb.plusargs.get("core_period_ps", 2444))
        self.bus_ps = int(cocotb.plusargs.get("bus_period_ps", 2500))
        cdb = pyuvm.ConfigDB()
        cdb.set(None, "*", "dut", self.dut)
        cdb.set(None, "*", "dma_cfg", self.cfg)
        cdb.set(None, "*", "seed", self.SEED)
        cdb.set(None, "*", "mem_size", MEM_SIZE)
        cdb.set(None, "*", "core_period_ps", self.core_ps)
        cdb.set(None, "*", "watchdog_cycles", self.WATCHDOG_CYCLES)
        cdb.set(None, "*", "watchdog_period_ps", self.core_ps)
        self.mem_config = self.mem_cfg()
        cdb.set(None, "*", "axi_mem_cfg", self.mem_config)
        self.env = DmaEnv("env", self)
        self.rng = random.Random(self.SEED)

    def connect_phase(self):
        self.mem = self.env.mem
        self.regs = self.env.regs
        self.sb = self.env.sb
        self.epoch = self.env.epoch
        self.map = self.env.map
        self.snap = self.env.snap
        self.reader = self.env.reader
        self.slot_beats = [rm.slot_beats(r, self.cfg) for r in range(rm.NUM_RINGS)]

    async def run_phase(self):
        self.raise_objection()
        self.report(f"memory {self.mem_config.describe()}")
        bits = int(self.dut.epoch_rec_bits_o.value)
        assert bits == dt.epoch_rec_in_bits(self.cfg), \
            f"epoch_rec_in_t has {bits} bits, the test packs {dt.epoch_rec_in_bits(self.cfg)}"
        try:
            await self.reset_design()
            await self.run_body()
            self.report(f"memory: {self.mem.summary()}")
        finally:
            self.drop_objection()

    async def run_body(self):
        raise NotImplementedError

    # ---- Reset ---------------------------------------------------------------------------------
    async def reset_design(self, core: bool = True, bus: bool = True, hold_cycles: int = 8):
        """Assert the chosen resets with a real falling edge, hold them, release at a falling
        clock edge, then wait the 16 core cycles of the integration guide."""
        dut = self.dut
        handles = ([dut.rst_core_ni] if core else []) + ([dut.rst_bus_ni] if bus else [])
        await assert_resets(handles)
        await ClockCycles(dut.clk_core_o, hold_cycles)
        await FallingEdge(dut.clk_core_o)
        for handle in handles:
            handle.value = 1
        await ClockCycles(dut.clk_core_o, 16)

    # ---- Rings ---------------------------------------------------------------------------------
    def ring_base(self, r: int, offset: int = 0) -> int:
        return RING_HIGH[r] + RING_OFFSETS[r] + offset

    async def enable_ring(self, r: int, size_code: int, count: int = 0, timeout: int = 0,
                          base: int | None = None, poll: bool = True) -> None:
        """Program and enable a ring; its RING_WR and RING_RD must then read 0 and its status
        running."""
        base = self.ring_base(r) if base is None else base
        self.regs.set_poll(r, False)
        await self.regs.ring_write(r, rm.BASE_LO, base & 0xFFFFFFFF)
        await self.regs.ring_write(r, rm.BASE_HI, base >> 32)
        await self.regs.ring_write(r, rm.TIMEOUT, timeout)
        self.sb.ring_enabled(r, base, size_code, count, timeout)
        await self.regs.ring_write(r, rm.CTRL, rm.ctrl_value(size_code, count))
        status = await self.regs.ring_read(r, rm.STATUS)
        assert status & rm.STATUS_RUNNING, f"{rm.RING_NAMES[r]} ring not running after its " \
            f"enable (RING_STATUS {status:#x})"
        assert not status & rm.STATUS_REFUSED, f"{rm.RING_NAMES[r]} ring enable refused"
        for offset, name in ((rm.WR, "RING_WR"), (rm.RD, "RING_RD")):
            value = await self.regs.ring_read(r, offset)
            assert value == 0, f"{rm.RING_NAMES[r]} ring: {name} = {value} after the enable"
        # The specification does not say whether an enable clears RING_DROPPED: the tests
        # count the drops of one enable from the value read here.
        self.sb.rings[r].dropped_base = await self.regs.ring_read(r, rm.DROPPED)
        self.regs.set_poll(r, poll)

    async def disable_ring(self, r: int) -> None:
        self.regs.set_poll(r, False)
        ctrl = await self.regs.ring_read(r, rm.CTRL)
        await self.regs.ring_write(r, rm.CTRL, ctrl & ~rm.CTRL_ENABLE)
        self.sb.ring_disabled(r)

    # ---- Traffic -------------------------------------------------------------------------------
    def send_epochs(self, count: int) -> list[dict]:
        sent = []
        for _ in range(count):
            record = recs.random_epoch(self.rng, self.cfg)
            self.epoch.send(record)
            sent.append(record)
        return sent

    def send_beat_records(self, r: int, count: int, min_beats: int = 1,
                          max_beats: int | None = None) -> None:
        driver = self.map if r == rm.RING_MAP else self.snap
        rec_type = recs.REC_CORR_MAP if r == rm.RING_MAP else recs.REC_SNAPSHOT
        max_beats = self.slot_beats[r] if max_beats is None else max_beats
        for _ in range(count):
            driver.send(recs.random_beats(self.rng, rec_type,
                                          self.rng.randint(min_beats, max_beats)))

    async def wait_for(self, what: str, predicate, limit_cycles: int, step: int = 64) -> None:
        for _ in range(0, limit_cycles, step):
            if predicate():
                return
            await ClockCycles(self.dut.clk_core_o, step)
        if not predicate():
            raise AssertionError(f"{what}: not reached within {limit_cycles} core cycles")

    async def wait_exposed(self, r: int, records: int, limit_cycles: int = 40_000) -> None:
        ring = self.sb.rings[r]
        await self.wait_for(f"{ring.name} ring exposing {records} records",
                            lambda: ring.wr_seen >= records, limit_cycles, step=16)

    def inputs_busy(self) -> bool:
        return self.epoch.busy() or self.map.busy() or self.snap.busy() or self.reader.busy()

    async def drain(self, rings=None, limit_cycles: int | None = None) -> None:
        """Until the inputs are empty, every record taken by a running ring is exposed and
        matched by the host, and every burst has its response."""
        limit = self.DRAIN_CYCLES if limit_cycles is None else limit_cycles
        rings = [r for r in range(rm.NUM_RINGS) if self.sb.rings[r].enabled] \
            if rings is None else rings

        def done() -> bool:
            if self.inputs_busy() or any(self.sb.outstanding):
                return False
            for r in rings:
                ring = self.sb.rings[r]
                if ring.stop_record is None and ring.pending():
                    # A ring that may drop records is done once the design is idle: what is
                    # still pending then was dropped (final_checks counts it).
                    if not ring.drop_ok or not int(self.dut.idle_o.value):
                        return False
            return True

        try:
            await self.wait_for("drain", done, limit)
        except AssertionError as err:
            for r in range(rm.NUM_RINGS):
                self.regs.set_poll(r, False)
            reads = []
            for r in rings:
                values = [(await self.regs.access(rm.reg(r, off), False))[0]
                          for off in (rm.WR, rm.RD, rm.STATUS)]
                reads.append(f"{rm.RING_NAMES[r]} RING_WR, RD, STATUS read {values}")
            raise AssertionError(f"{err}: {self.state_text()}; {', '.join(reads)}") from None
        # The last polls and RD writes settle.
        await ClockCycles(self.dut.clk_core_o, 200)

    def state_text(self) -> str:
        parts = [f"inputs busy: epoch {self.epoch.busy()} map {self.map.busy()} snapshot "
                 f"{self.snap.busy()} read {self.reader.busy()}",
                 f"bursts without B per ID {[len(q) for q in self.sb.outstanding]}",
                 f"idle_o {int(self.dut.idle_o.value)}"]
        for ring in self.sb.rings:
            if ring.enabled:
                parts.append(f"{ring.name}: accepted {ring.accepted}, acknowledged "
                             f"{ring.acked_prefix}, RING_WR seen {ring.wr_seen}, RD {ring.rd}, "
                             f"pending {ring.pending()}, bursts {len(ring.bursts)}")
        return "; ".join(parts)

    async def check_idle(self) -> None:
        await self.wait_for("idle_o high once the traffic has drained",
                            lambda: bool(int(self.dut.idle_o.value)), 2_000, step=8)

    # ---- End of test ---------------------------------------------------------------------------
    async def final_checks(self, rings=None, expect_dropped=None) -> None:
        """Every enabled ring (or the ones given): all records taken are exposed and matched,
        RING_WR reads what the host saw, RING_DROPPED counts the records the host found
        missing; then the scoreboard's and the read client's end checks."""
        rings = [r for r in range(rm.NUM_RINGS) if self.sb.rings[r].enabled] \
            if rings is None else rings
        for r in rings:
            ring = self.sb.rings[r]
            wr = await self.regs.ring_read(r, rm.WR)
            ring.consume(wr, self.mem)
            if ring.errors:
                raise AssertionError(ring.errors[0])
            if ring.stop_record is None and ring.drop_ok:
                # Records still pending with the design idle were dropped after the last one
                # written (the newest are the ones dropped).
                ring.skipped += ring.pending()
                for queue in ring.expected:
                    queue.clear()
            if ring.stop_record is None:
                assert ring.pending() == 0, f"{ring.name} ring: {ring.pending()} records " \
                    f"taken but never exposed (RING_WR = {wr})"
            dropped = await self.regs.ring_read(r, rm.DROPPED) - ring.dropped_base
            want = ring.skipped if expect_dropped is None else expect_dropped.get(r, 0)
            assert dropped == want, f"{ring.name} ring: RING_DROPPED = {dropped}, the host " \
                f"found {want} records missing"
        self.sb.final_check()
        self.reader.final_check()

    async def hold_rd(self, r: int) -> None:
        """The host stops releasing records of the ring (RING_RD stays where it is)."""
        self.sb.rd_mode[r] = "hold"

    async def release_rd(self, r: int, value: int | None = None) -> None:
        """The host releases every record consumed (or up to value) and follows again."""
        ring = self.sb.rings[r]
        value = ring.consumed if value is None else value
        self.sb.set_rd(r, value)
        await self.regs.ring_write(r, rm.RD, value)
        ring.rd_acked = value
        self.sb.rd_mode[r] = "follow"

    def bursts(self, r: int, since: int = 0) -> list[tuple]:
        """(addr, beats, bus cycle) of the ring's bursts from AW number `since` on."""
        return [(a, n, c) for i, (bid, a, n, c) in enumerate(self.sb.aw_log)
                if bid == r and i >= since]

    async def check_slots(self, r: int) -> None:
        """Every slot still holds the last record the host matched in it."""
        ring = self.sb.rings[r]
        for slot, data in ring.slot_data.items():
            now = self.mem.read(ring.base + slot * ring.slot_bytes, len(data))
            assert now == data, f"{ring.name} ring: slot {slot} changed after its record was " \
                f"matched"

    def report(self, text: str) -> None:
        self.logger.info(text)
        print(text, flush=True)

    async def sleep_cycles(self, cycles: int) -> None:
        await Timer(cycles * self.core_ps, "ps")
