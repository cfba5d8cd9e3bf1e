"""Base test of the lane harness acg_tb_lane (dv/tb/lane/)."""

from __future__ import annotations

import random

import cocotb
import numpy as np
from cocotb.triggers import FallingEdge, Timer
from pyuvm import ConfigDB, uvm_test

from env.common.core_types import CoreTypes
from env.lane.lane_cfg import CODE_RATE_MAX, CORE_PERIOD_PS, RAM_SHADOW, RAM_START, \
    SBUF_WORD_SAMPLES, WEIGHT_CODE, buffer_window, config_of
from env.lane.lane_monitor import LaneMonitor
from env.lane.lane_ram_driver import LaneRamDriver
from env.lane.lane_channel import LaneChannel
from env.lane.lane_scoreboard import LaneScoreboard
from env.lane.lane_structs import MCODE_WR, check_widths

STIM_SAMPLES = 1 << 17


class LaneTestBase(uvm_test):
    """Stimulus, channel start, test scheduler script, waiting and the end-of-test checks.

    A test builds channels (LaneChannel), starts them (RAM START plus arming the test
    scheduler), writes a grant script and runs it; check() compares every epoch output of every
    channel with the reference model through LaneScoreboard.
    """

    SEED = 1
    MAX_CYCLES = 2_000_000
    RSP_STALL_PCT = 0
    EO_STALL_PCT = 0

    def build_phase(self):
        self.dut = cocotb.top
        self.cfg = config_of(self.dut)
        self.types = CoreTypes(self.cfg)
        self.rng = random.Random(self.SEED)
        self.nprng = np.random.default_rng(self.SEED)
        ConfigDB().set(None, "*", "dut", self.dut)
        ConfigDB().set(None, "*", "types", self.types)
        self.monitor = LaneMonitor("monitor", self)
        self.ram = LaneRamDriver(self.dut, self.types)
        self.nb = self.cfg["num_bands"]
        self.L = self.cfg["lane_samples"]
        self.NF = self.cfg["num_fingers"]
        self.NL = self.cfg["num_lanes"]
        self.window = buffer_window(self.cfg)
        self.channels = []
        self.samples = []
        self.profiles = {}
        self.mcode = {}

    # ---- harness control -------------------------------------------------------------------
    def set_vector(self, signal, values, width):
        signal.value = sum((int(v) & ((1 << width) - 1)) << (width * i)
                           for i, v in enumerate(values))

    async def reset(self):
        dut = self.dut
        t = self.types
        check_widths([(dut.eo_data_o, t.epoch_out), (dut.gr_data_o, t.slot_grant),
                      (dut.sd_data_o, t.slot_done), (dut.ram_cmd_i, t.ram_cmd),
                      (dut.loop_upd_i, t.loop_upd), (dut.mcode_wr_i, MCODE_WR)])
        dut.rst_ni.value = 0
        for name in ("stim_load_i", "band_running_i", "wr_load_i", "wr_load_idx_i", "wr_period_i",
                     "ram_cmd_valid_i", "ram_cmd_i", "loop_upd_valid_i", "loop_upd_i",
                     "profiles_i", "mcode_wr_valid_i", "mcode_wr_i", "script_load_i",
                     "script_len_i", "run_i", "skip_i", "arm_valid_i", "arm_chan_i", "arm_band_i",
                     "arm_idx_i"):
            getattr(dut, name).value = 0
        dut.watchdog_cycles_i.value = self.MAX_CYCLES
        dut.rsp_stall_pct_i.value = self.RSP_STALL_PCT
        dut.eo_stall_pct_i.value = self.EO_STALL_PCT
        await Timer(5 * CORE_PERIOD_PS, "ps")
        await FallingEdge(dut.clk)
        dut.rst_ni.value = 1
        await FallingEdge(dut.clk)

    async def cycles(self, n):
        if n > 0:
            await Timer(n * CORE_PERIOD_PS, "ps")

    def now(self) -> int:
        return int(self.dut.cycle_o.value)

    def chan(self, k: int) -> int:
        """Global channel of local channel k of the lane under test (lane 0)."""
        return k * self.NL

    async def load_stimulus(self, amplitude=None, kind="random"):
        """Random samples for every band, within the stored range, written and loaded."""
        b = self.cfg["sbuf_comp_bits"]
        lim = (1 << (b - 1)) - 1
        self.samples = []
        for band in range(self.nb):
            if kind == "full":
                i = self.nprng.choice([-lim, lim], STIM_SAMPLES)
                q = self.nprng.choice([-lim, lim], STIM_SAMPLES)
            else:
                a = lim if amplitude is None else amplitude
                i = self.nprng.integers(-a, a + 1, STIM_SAMPLES)
                q = self.nprng.integers(-a, a + 1, STIM_SAMPLES)
            self.samples.append((i.astype(np.int64), q.astype(np.int64)))
            mask = (1 << b) - 1
            words = ((i & mask) << b) | (q & mask)
            with open(f"stim_b{band}.hex", "w") as f:
                f.write("\n".join(f"{int(w):x}" for w in words))
                f.write("\n")
        self.dut.stim_load_i.value = 1
        await FallingEdge(self.dut.clk)
        self.dut.stim_load_i.value = 0
        await FallingEdge(self.dut.clk)

    async def setup_writers(self, wr_idx, period=None, running=None):
        dut = self.dut
        self.set_vector(dut.wr_load_idx_i, wr_idx, 48)
        self.set_vector(dut.wr_period_i, period or [0] * self.nb, 16)
        dut.band_running_i.value = (1 << self.nb) - 1 if running is None else running
        dut.wr_load_i.value = (1 << self.nb) - 1
        await FallingEdge(dut.clk)
        dut.wr_load_i.value = 0
        await FallingEdge(dut.clk)

    async def setup_writers_for(self, first_start, static_idx, reach, channels=1):
        """Writers for a run that reads from first_start up to about reach with `channels`
        channels sharing the lane. When the buffer holds static_idx - first_start samples
        (handset), the writers stay frozen at static_idx; when it holds reach - first_start, at
        first_start plus the buffer window; else (the smaller wearable buffer) they start 4,096
        samples ahead of first_start and move at the lane's rate shared by the channels, so that
        the channels wait for them and never lag by a whole window."""
        if static_idx - first_start <= self.window:
            await self.setup_writers([static_idx] * self.nb)
        elif reach - first_start <= self.window:
            await self.setup_writers([first_start + self.window] * self.nb)
        else:
            period = -(-SBUF_WORD_SAMPLES * channels // self.L)
            await self.setup_writers([first_start + 4096] * self.nb, [period] * self.nb)

    def wr_idx(self, band=0) -> int:
        return (int(self.dut.wr_idx_o.value) >> (48 * band)) & ((1 << 48) - 1)

    def random_profile(self):
        fingers = []
        for f in range(self.NF):
            w = [0] * 16
            if f < 3:
                w[4 + 2 * f] = 1          # early, prompt, late
            else:
                for j in self.rng.sample(range(16), self.rng.randrange(1, 5)):
                    w[j] = self.rng.choice([-2, -1, 1, 2])
            fingers.append(w)
        return fingers

    def set_profiles(self, profiles):
        """profiles: dict profile index -> NF lists of 16 weights (others all zero)."""
        self.profiles = {p: [list(f) for f in profiles.get(p, [[0] * 16] * self.NF)]
                         for p in range(self.cfg["num_profiles"])}
        word = 0
        for p in range(self.cfg["num_profiles"]):
            for f, weights in enumerate(self.profiles[p]):
                func = sum(WEIGHT_CODE[w] << (3 * j) for j, w in enumerate(weights))
                word |= func << (48 * (p * self.NF + f))
        self.dut.profiles_i.value = word

    async def load_mcode(self, slot, chips):
        dut = self.dut
        chips = list(chips) + [0] * (-len(chips) % 32)
        self.mcode[slot] = list(chips)
        for w in range(len(chips) // 32):
            word = sum(int(chips[32 * w + i]) << i for i in range(32))
            dut.mcode_wr_i.value = MCODE_WR.pack({"slot": slot, "word": w, "chips": word})
            dut.mcode_wr_valid_i.value = 1
            await FallingEdge(dut.clk)
            assert int(dut.mcode_wr_ready_o.value), "mcode_wr_ready_o low"
        dut.mcode_wr_valid_i.value = 0
        await FallingEdge(dut.clk)

    async def start_channel(self, ch: LaneChannel):
        """ChanRamStart, then arm the test scheduler for the channel's first grant."""
        await self.ram.send(RAM_START, ch.chan, ch.cfg, ch.start, ch.shadow)
        dut = self.dut
        dut.arm_chan_i.value = ch.chan
        dut.arm_band_i.value = int(ch.cfg.get("band", 0))
        dut.arm_idx_i.value = ch.start["start_idx"]
        dut.arm_valid_i.value = 1
        await FallingEdge(dut.clk)
        dut.arm_valid_i.value = 0
        if ch.mcode is None and ch.cfg.get("code_src", 0) == 1:
            ch.mcode = self.mcode
        self.channels.append(ch)

    async def commit(self, ch: LaneChannel, shadow: dict, at_cycle=None) -> int:
        """Host SHADOW commit: ChanRamShadow; records the landing cycle."""
        if at_cycle is None:
            landed = await self.ram.send(RAM_SHADOW, ch.chan, shadow=shadow)
        else:
            landed = await self.ram.send_at(at_cycle, RAM_SHADOW, ch.chan, shadow=shadow)
        ch.commits.append((landed, dict(shadow)))
        return landed

    async def run_script(self, script, skip=False):
        """script: list of (global channel, group cap); starts the test scheduler on it. With
        skip, an entry whose channel has fewer than SlotGroupsMin groups written is skipped
        instead of waited for."""
        with open("grants.hex", "w") as f:
            for chan, cap in script:
                f.write(f"{(chan & 0xFF) | ((cap & 0x1FF) << 8):08x}\n")
        dut = self.dut
        dut.script_len_i.value = len(script)
        dut.skip_i.value = int(skip)
        dut.script_load_i.value = 1
        await FallingEdge(dut.clk)
        dut.script_load_i.value = 0
        dut.run_i.value = 1
        await FallingEdge(dut.clk)

    async def wait_done(self, max_cycles):
        dut = self.dut
        start = self.now()
        while not int(dut.done_o.value):
            await self.cycles(200)
            mon = self.monitor
            assert self.now() - start < max_cycles, \
                f"the grant script did not finish within {max_cycles} cycles: " \
                f"{len(mon.grants)} grants, {len(mon.dones)} slot ends, {len(mon.epochs)} " \
                f"epochs, {len(mon.loads)} slot loads; last grant {mon.grants[-1:]}, last slot " \
                f"end {mon.dones[-1:]}"
        dut.run_i.value = 0
        await self.cycles(50)

    # ---- channels ------------------------------------------------------------------------------
    def random_channel(self, k, start_idx, band=0, code_len=(31, 300), periods=(1, 4),
                       profile=None, boc=None, sec=None):
        """A random legal channel (dual-LFSR code) of local index k."""
        rng = self.rng
        code_len = rng.randrange(*code_len)
        a_len, b_len = rng.randrange(5, 15), rng.randrange(5, 15)
        cfg = {
            "band": band, "code_src": 0, "code_len": code_len,
            "lfsr_a_len": a_len, "lfsr_a_taps": rng.randrange(1, 1 << a_len),
            "lfsr_a_init": rng.randrange(1, 1 << a_len),
            "lfsr_a_short": (0 if rng.random() < 0.7 or code_len <= 6
                             else rng.randrange(6, code_len)),
            "lfsr_b_len": b_len, "lfsr_b_taps": rng.randrange(1, 1 << b_len),
            "lfsr_b_init": rng.randrange(1, 1 << b_len),
            "boc_en": int(rng.random() < 0.4) if boc is None else boc,
            "epoch_periods": rng.randrange(*periods), "loop_closed": 0,
        }
        sec_len = (0 if rng.random() < 0.5 else rng.randrange(2, 30)) if sec is None else sec
        cfg["sec_len"] = sec_len
        cfg["sec_code"] = rng.getrandbits(128)
        start = {"start_idx": start_idx, "code_chip": rng.randrange(code_len),
                 "code_frac": rng.getrandbits(32), "sec_idx": rng.randrange(max(sec_len, 1)),
                 "period_idx": rng.randrange(cfg["epoch_periods"]),
                 "carr_phase": rng.getrandbits(32)}
        shadow = self.random_shadow(profile)
        return LaneChannel(self.chan(k), cfg, start, shadow)

    def random_shadow(self, profile=None):
        rng = self.rng
        return {"code_rate": rng.choice([CODE_RATE_MAX, rng.randrange(0x2000_0000, CODE_RATE_MAX)]),
                "carr_rate": rng.randrange(-(1 << 29), 1 << 29) & 0xFFFF_FFFF,
                "profile": rng.randrange(self.cfg["num_profiles"]) if profile is None else profile,
                "tap_spacing": rng.randrange(4)}

    # ---- checks --------------------------------------------------------------------------------
    def check(self, channels=None):
        sb = LaneScoreboard(self.cfg, self.samples, self.profiles)
        total = 0
        for ch in channels or self.channels:
            total += sb.check_channel(ch, self.monitor)
        # Every granted slot answered once, in grant order per channel.
        assert len(self.monitor.dones) == len(self.monitor.grants), \
            f"{len(self.monitor.grants)} grants, {len(self.monitor.dones)} slot ends"
        self.logger.info(f"{len(self.channels)} channels, {total} epochs bit-exact, "
                         f"{len(self.monitor.grants)} slots")
        return total
