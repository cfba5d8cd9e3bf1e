"""Base test of the loop-engine harness acg_tb_loop (dv/tb/loop/)."""

from __future__ import annotations

import random

import cocotb
from cocotb.triggers import FallingEdge, Timer
from pyuvm import uvm_test

from acg_model import loop, params
from env.loop import loop_channel
from env.lane.lane_cfg import CODE_RATE_MAX, CORE_PERIOD_PS, config_of
from env.lane.lane_structs import check_widths
from env.loop.loop_log import LoopLog
from env.loop.loop_reg_port import LoopRegPort
from env.loop.loop_scoreboard import LoopScoreboard
from env.loop.loop_structs import REG_REQ, REG_RSP, LoopTypes

MASK32 = (1 << 32) - 1


class LoopTestBase(uvm_test):
    """Reset, register programming through the window, epoch pushing, waiting and the
    end-of-test checks against the model (LoopScoreboard)."""

    SEED = 1
    MAX_CYCLES = 400_000
    GAP_PCT = 0
    UPD_STALL_PCT = 0
    REC_STALL_PCT = 0
    REC_SPACING = 0

    def build_phase(self):
        self.dut = cocotb.top
        self.cfg = config_of(self.dut)
        self.types = LoopTypes(self.cfg)
        self.NL = self.cfg["num_lanes"]
        self.NC = self.cfg["num_channels"]
        self.NF = self.cfg["num_fingers"]
        self.rng = random.Random(self.SEED)
        self.engine = loop.LoopEngine(self.cfg["name"])
        self.regs = loop.LoopRegs(self.engine)
        self.port = LoopRegPort(self.dut, self.regs)
        self.log = LoopLog(self.types)
        self.sb = LoopScoreboard(self.engine, self.NL)
        self.pushed = 0

    async def reset(self):
        dut = self.dut
        check_widths([(dut.push_data_i, self.types.lock_epoch), (dut.reg_req_i, REG_REQ),
                      (dut.reg_rsp_o, REG_RSP)])
        for name in ("push_valid_i", "push_data_i", "release_i", "reg_req_valid_i",
                     "reg_req_i", "chk_plant_rec_i"):
            getattr(dut, name).value = 0
        dut.watchdog_cycles_i.value = self.MAX_CYCLES
        dut.gap_pct_i.value = self.GAP_PCT
        dut.upd_stall_pct_i.value = self.UPD_STALL_PCT
        dut.rec_stall_pct_i.value = self.REC_STALL_PCT
        dut.rec_spacing_i.value = self.REC_SPACING
        # Reset from time 0 (before the first clock edge: the flops start from random values
        # and the assertions of the design are live whenever reset is released).
        dut.rst_ni.value = 0
        await Timer(5 * CORE_PERIOD_PS, "ps")
        await FallingEdge(dut.clk)
        dut.rst_ni.value = 1
        await FallingEdge(dut.clk)

    def now(self) -> int:
        return int(self.dut.cycle_o.value)

    # ---- programming ---------------------------------------------------------------------------
    async def program(self, sets: dict, channels: dict):
        """Coefficient sets {set: (pairs, mode)} and channel parameters {chan: params dict}."""
        await self.port.write_coefs(sets)
        for chan, prm in channels.items():
            await self.port.write_channel(chan, prm)

    def base_params(self, **extra) -> dict:
        prm = dict(enable=1, override=0, pilot=0, band=0, fe=0, fp=1, fl=2, lock_sel=0,
                   set_pull=0, set_track=0, set_long=0, ratio=0, carr_aid=0, code_aid=0,
                   carr_ovr=0, code_ovr=0)
        prm.update(extra)
        return prm

    # ---- epochs --------------------------------------------------------------------------------
    async def push(self, epoch: dict, lock: dict | None = None):
        """Queue one epoch with its lock results (all zero when not given)."""
        dut = self.dut
        lk = dict(loop.zero_lock(), **(lock or {}))
        dut.push_data_i.value = self.types.lock_epoch_word(epoch, lk)
        dut.push_valid_i.value = 1
        await FallingEdge(dut.clk)
        dut.push_valid_i.value = 0
        self.pushed += 1

    async def release(self, on=True):
        self.dut.release_i.value = int(on)
        await FallingEdge(self.dut.clk)

    async def wait_count(self, signal, value, max_cycles=100_000):
        start = self.now()
        while int(signal.value) < value:
            await Timer(20 * CORE_PERIOD_PS, "ps")
            assert self.now() - start < max_cycles, \
                f"{signal._name} at {int(signal.value)}, not {value} after {max_cycles} cycles"
        await FallingEdge(self.dut.clk)

    async def drain(self, max_cycles=100_000):
        """Wait until every pushed epoch has its record, then check everything so far."""
        await self.wait_count(self.dut.rec_count_o, self.pushed, max_cycles)
        for _ in range(60):
            await FallingEdge(self.dut.clk)
        self.check()

    def check(self):
        self.log.update()
        self.sb.check(self.log)

    def final(self):
        self.log.update()
        self.sb.final(self.log)
        assert self.sb.checked_records == self.pushed, \
            f"{self.sb.checked_records} records checked for {self.pushed} epochs pushed"
        self.logger.info(f"{self.sb.checked_records} records and {self.sb.checked_updates} "
                         f"updates bit-exact; {self.port.accesses} register accesses")

    def random_acc(self, bits=None) -> int:
        bits = self.rng.choice([0, 1, 4, 8, 12, 15, 16, 17, 20, 24, 28, 31, 32]) \
            if bits is None else bits
        if bits == 32:
            return self.rng.choice([-(1 << 31), (1 << 31) - 1, -(1 << 31) + 1])
        if bits == 0:
            return 0
        return self.rng.randrange(-(1 << bits) + 1, 1 << bits)

    def random_epoch(self, chan, idx, flags=0, code_rate=None, carr_rate=None, bits=None,
                     samples=None):
        rng = self.rng
        b = rng.choice([4, 12, 16, 20, 24, 28, 31, 32]) if bits is None else bits
        acc_i = [self.random_acc(rng.choice([b, b, b - 1, 0]) if b else 0) for _ in range(self.NF)]
        acc_q = [self.random_acc(rng.choice([b, b, b - 1, 0]) if b else 0) for _ in range(self.NF)]
        if samples is None:
            samples = rng.choice([1, 4092, 4093, 16368, 81840, rng.randrange(1, 1 << 20),
                                  (1 << 22) - 1, 1 << 22, rng.randrange(1 << 22, 1 << 30)])
        start = rng.getrandbits(40)
        if code_rate is None:
            code_rate = rng.randrange(0, CODE_RATE_MAX + 1)
        return {
            "chan": chan, "gen": rng.getrandbits(4), "band": self.engine.params[chan]["band"],
            "epoch_idx": idx & MASK32, "start_idx": start, "end_idx": start + samples,
            "flags": flags, "code_chip": rng.getrandbits(14), "code_frac": rng.getrandbits(32),
            "carr_phase": rng.getrandbits(32), "carr_cycles": rng.getrandbits(32),
            "code_rate": code_rate,
            "carr_rate": rng.getrandbits(32) if carr_rate is None else carr_rate & MASK32,
            "acc_i": acc_i, "acc_q": acc_q,
        }

    def random_lock(self, sym_end=None) -> dict:
        """Random lock results: status bits (pull-in, tracking and long profiles), symbol ends,
        now and then a false-lock correction."""
        rng = self.rng
        status = rng.getrandbits(6)
        if rng.random() < 0.5:
            status &= ~(1 << 5)                     # false lock less often
        corr = rng.random() < 0.04
        return {"status": status, "cn0": rng.getrandbits(16),
                "sym_end": int(rng.random() < 0.3) if sym_end is None else int(sym_end),
                "sym_valid": rng.getrandbits(1), "sym_bit": rng.getrandbits(1),
                "sym_soft": rng.getrandbits(16), "fll_corr": int(corr),
                "carr_corr": rng.choice([0, rng.getrandbits(32),
                                         rng.randrange(-60000, 60000) & MASK32])}

    def random_flags(self, first=False) -> int:
        rng = self.rng
        flags = 0
        if first and rng.random() < 0.5:
            flags |= params.FLAG_PARTIAL
        if rng.random() < 0.08:
            flags |= params.FLAG_SHADOW_HOST
        if rng.random() < 0.05:
            flags |= params.FLAG_OVERRUN
        if rng.random() < 0.1:
            flags |= params.FLAG_SHADOW_LOOP
        if rng.random() < 0.04:
            flags |= params.FLAG_LATE_UPDATE
        if rng.random() < 0.05:
            flags |= params.FLAG_ACC_OVERFLOW
        return flags

    # ---- closed loop ---------------------------------------------------------------------------
    async def closed_loop(self, runs, epochs, events=None):
        """Run the design in closed loop on channels: runs is a list of (Channel, LockSource)
        (env.loop.loop_channel), one epoch of each per step, pushed with its lock results; every
        record and update is awaited and checked against the model, and the design's update
        applied to its channel's replica for the boundary it targets. events maps a step to an
        async function called before the step's epochs are formed (host actions)."""
        dut = self.dut
        for step in range(epochs):
            if events and step in events:
                await events[step]()
            for ch, src in runs:
                e = ch.epoch
                ep = ch.next_epoch()
                lk = src.lock(e, complex(ep["acc_i"][1], ep["acc_q"][1]))
                await self.push(ep, lk)
            await self.wait_count(dut.rec_count_o, self.pushed, 4000)
            self.check()
            await self.wait_count(dut.upd_count_o, self.sb.model_updates + self.upd_offset,
                                  4000)
            self.check()
            for item in self.log.updates[self.applied:]:
                upd = item["upd"]
                for ch, _src in runs:
                    if ch.chan == upd["chan"]:
                        ch.apply_update(upd)
            self.applied = len(self.log.updates)

    upd_offset = 0      # updates taken before the scoreboard started (a test with a reset)
    applied = 0         # updates of the log applied to the channels

    def sky_channel(self, chan, *, cn0, doppler, carr_hz, seed, chip_doppler=None, tau0=0.5,
                    bits=True, inverted=False, rate=0.0, spacing=1.0, periods=1):
        """A closed-loop channel (env.loop.loop_channel.Channel) of this configuration's fingers on a
        GPS L1 C/A signal; the first words at carr_hz and the chip rate of chip_doppler (the
        signal's Doppler when not given)."""
        sig = loop_channel.ca_signal(cn0=cn0, doppler=doppler, seed=seed, tau0=tau0, bits=bits,
                                     inverted=inverted, rate=rate)
        chip = loop_channel.nominal_chip_hz(doppler if chip_doppler is None else chip_doppler)
        return loop_channel.Channel(sig, carr_hz=carr_hz, chip_hz=chip, spacing=spacing,
                                    epoch_periods=periods, num_fingers=self.NF, chan=chan,
                                    band=self.engine.params[chan]["band"])

    def distinct_sets(self, n=3):
        return tuple(self.rng.sample(range(self.engine.loop_sets), n))
