"""Base test of the channel scheduler harness acg_tb_sched (dv/tb/sched/)."""

from __future__ import annotations

import json
import random

import cocotb
from cocotb.triggers import FallingEdge, Timer
from pyuvm import ConfigDB, uvm_test

from env.common.core_types import CoreTypes
from env.lane.lane_cfg import CMD_START, CORE_PERIOD_PS, SBUF_WORD_SAMPLES, buffer_window, config_of
from env.lane.lane_structs import check_widths
from env.sched.sched_cmd_item import SchedCmdItem
from env.sched.sched_cmd_seq import SchedCmdSeq
from env.lane.lane_cfg import CMD_STOP, RAM_START
from env.sched.sched_edf_checker import SchedGrantChecker
from env.sched.sched_env import SchedEnv
from env.sched.sched_ref_model import SchedRefModel, unit_constants


def legal_cfg(**fields) -> dict:
    """A legal chan_cfg_t: a 1,023-chip dual-LFSR code, one period per epoch, band 0."""
    cfg = {
        "band": 0, "code_src": 0, "mcode_slot": 0, "code_len": 1023,
        "lfsr_a_len": 10, "lfsr_a_taps": 0x204, "lfsr_a_init": 0x3FF, "lfsr_a_short": 0,
        "lfsr_b_len": 10, "lfsr_b_taps": 0x3A6, "lfsr_b_init": 0x3FF, "boc_en": 0,
        "sec_len": 0, "sec_code": 0, "epoch_periods": 1, "loop_closed": 0,
    }
    cfg.update(fields)
    return cfg


def legal_shadow(**fields) -> dict:
    shadow = {"code_rate": 0x4000_0000, "carr_rate": 0, "profile": 0, "tap_spacing": 0}
    shadow.update(fields)
    return shadow


def problem_kind(text: str) -> str:
    """The kind of a checker problem line, for the summary."""
    for kind in ("max_groups", "earlier deadline", "before its deadline", "not taking part",
                 "start_idx", "first", "without a grant", "state", "overrun event"):
        if kind in text:
            return kind
    return "other"


class SchedTestBase(uvm_test):
    """Builds the environment, resets the harness and offers helpers to the tests:
    band writers and band runs, the lane model's per-channel epoch lengths, START and other
    commands, loop updates, the power hooks, waits in cycles (through one timer, not per-cycle
    callbacks) and the end-of-test checks (no harness error, one slot in flight per channel,
    and every grant, state and event against the reference model SchedRefModel through
    SchedGrantChecker)."""

    LANE_IDX = 0
    MAX_CYCLES = 400_000
    SEED = 1

    def build_phase(self):
        self.dut = cocotb.top
        self.cfg = config_of(self.dut)
        self.types = CoreTypes(self.cfg)
        self.rng = random.Random(self.SEED)
        ConfigDB().set(None, "*", "dut", self.dut)
        ConfigDB().set(None, "*", "types", self.types)
        ConfigDB().set(None, "*", "cfg", self.cfg)
        self.env = SchedEnv("env", self)
        self.nb = self.cfg["num_bands"]
        self.num_local = self.cfg["num_channels"] // self.cfg["num_lanes"]
        self.window = buffer_window(self.cfg)
        self.decim = [4] * self.nb
        self.chan_band = [0] * self.num_local
        self.epoch_len = [4096] * self.num_local
        self.lane_cfg_error = [False] * self.num_local
        self.starts = []      # (cycle, local channel, start_idx) of STARTs that took effect
        self.wr_period = [0] * self.nb
        self.unit = unit_constants(self.cfg)
        self.gap_cycles = 0
        self.clear_records()

    def clear_records(self):
        """The inputs the reference model replays (cleared with the monitor at a reset)."""
        self.items = []       # every command item, in order
        self.updates = []     # (cycle, local channel, target epoch)
        self.running_log = [[] for _ in range(self.nb)]
        self.drain_log = []
        self.park_stops = []

    # ---- harness control -----------------------------------------------------------------------
    def chan(self, k: int) -> int:
        """Global channel of local channel k on the tested lane."""
        return k * self.cfg["num_lanes"] + self.LANE_IDX

    def set_vector(self, signal, values, width):
        signal.value = sum((int(v) & ((1 << width) - 1)) << (width * i)
                           for i, v in enumerate(values))

    async def reset(self):
        dut = self.dut
        t = self.types
        check_widths([(dut.host_cmd_i, t.host_cmd), (dut.readback_data_o, t.readback),
                      (dut.gr_data_o, t.slot_grant), (dut.sd_data_o, t.slot_done),
                      (dut.ram_data_o, t.ram_cmd)])
        dut.rst_ni.value = 0
        dut.watchdog_cycles_i.value = self.MAX_CYCLES
        dut.host_cmd_valid_i.value = 0
        dut.host_cmd_i.value = 0
        dut.ho_pool_i.value = 0
        dut.band_running_i.value = 0
        dut.wr_load_i.value = 0
        dut.wr_load_idx_i.value = 0
        dut.wr_period_i.value = 0
        dut.band_decim_i.value = 0
        dut.stub_load_i.value = 0
        dut.gap_cycles_i.value = 0
        dut.chan_band_i.value = 0
        dut.ram_stall_pct_i.value = 0
        dut.loop_upd_valid_i.value = 0
        dut.loop_upd_i.value = 0
        dut.drain_i.value = 0
        dut.park_stop_i.value = 0
        # Every memory-code slot loaded unless a test says otherwise.
        dut.mcode_loaded_i.value = self.mcode_loaded()
        await Timer(5 * CORE_PERIOD_PS, "ps")
        await FallingEdge(dut.clk)
        dut.rst_ni.value = 1
        self.env.monitor.clear()
        self.starts = []
        self.clear_records()
        self.running = 0
        await FallingEdge(dut.clk)

    def mcode_loaded(self) -> int:
        """mcode_loaded_i: one bit per memory-code slot, slot s in bit s (all loaded unless
        self.mcode_unloaded names slots)."""
        loaded = (1 << self.cfg["mcode_slots"]) - 1
        for slot in getattr(self, "mcode_unloaded", ()):
            loaded &= ~(1 << slot)
        return loaded

    async def cycles(self, n: int):
        """Wait n cycles from a falling edge to a falling edge (one timer)."""
        if n > 0:
            await Timer(n * CORE_PERIOD_PS, "ps")

    def now(self) -> int:
        return int(self.dut.cycle_o.value)

    async def setup_bands(self, wr_idx, period, decim=None, running=None):
        """Load the write index of every band and start its writer (one word per period)."""
        dut = self.dut
        self.wr_period = list(period)
        if decim is not None:
            self.decim = list(decim)
        self.set_vector(dut.wr_load_idx_i, wr_idx, 48)
        self.set_vector(dut.wr_period_i, period, 16)
        self.set_vector(dut.band_decim_i, self.decim, 6)
        # Held over two falling edges: a wait that ends on a falling edge's time step may see
        # that edge at once, and the load must span a rising edge.
        dut.wr_load_i.value = (1 << self.nb) - 1
        await FallingEdge(dut.clk)
        await FallingEdge(dut.clk)
        dut.wr_load_i.value = 0
        # The band runs from after the load: the jump of the index is no sample-period
        # crossing of the run (a real band's index moves only by its writer).
        await FallingEdge(dut.clk)
        await FallingEdge(dut.clk)
        self.set_running((1 << self.nb) - 1 if running is None else running)
        await FallingEdge(dut.clk)

    async def setup_nominal_bands(self, wr_idx) -> list:
        """Writers at the specification's clock ratio (five core cycles per port sample): band
        0 at D = 4 (20.46 Msps, 160 cycles per word), band 1 at D = 20 (4.092 Msps, 800);
        returns the word periods."""
        decim = [4, 20][:self.nb]
        period = [40 * d for d in decim]
        await self.setup_bands(list(wr_idx)[:self.nb], period, decim)
        return period

    def band_of(self, k: int) -> int:
        """The band of local channel k in the two-band tests: alternating on the handset."""
        return k % 2 if self.nb == 2 else 0

    def set_running(self, mask: int):
        """band_running_i, recorded for the model (call after a falling edge)."""
        self.dut.band_running_i.value = mask
        for b in range(self.nb):
            self.running_log[b].append((self.now(), (mask >> b) & 1))
        self.running = mask

    def set_drain(self, level: int):
        self.dut.drain_i.value = level
        self.drain_log.append((self.now(), level))

    async def park_stop(self):
        """One-cycle park_stop_i pulse, from a falling edge."""
        await FallingEdge(self.dut.clk)
        self.dut.park_stop_i.value = 1
        self.park_stops.append(self.now())
        await FallingEdge(self.dut.clk)
        self.dut.park_stop_i.value = 0

    async def loop_update(self, k: int, target: int):
        """One loop update stored in the lane's loop shadow, a one-cycle pulse."""
        dut = self.dut
        await FallingEdge(dut.clk)
        dut.loop_upd_i.value = self.types.loop_upd.pack({
            "chan": self.chan(k), "target_epoch": target, "code_rate": 0x4000_0000 + target,
            "carr_rate": 1000 * target})
        dut.loop_upd_valid_i.value = 1
        self.updates.append((self.now(), k, target))
        await FallingEdge(dut.clk)
        dut.loop_upd_valid_i.value = 0

    def wr_idx(self, band: int) -> int:
        return (int(self.dut.wr_idx_o.value) >> (48 * band)) & ((1 << 48) - 1)

    async def load_lane_model(self, gap_cycles=0):
        """Write lane_stub.hex from epoch_len/lane_cfg_error and load it."""
        with open("lane_stub.hex", "w") as f:
            for k in range(self.num_local):
                word = (self.epoch_len[k] & 0xFFFFFF) | (int(self.lane_cfg_error[k]) << 24)
                f.write(f"{word:08x}\n")
        dut = self.dut
        self.set_vector(dut.chan_band_i, self.chan_band, 1)
        dut.gap_cycles_i.value = gap_cycles
        self.gap_cycles = max(self.gap_cycles, gap_cycles)
        dut.stub_load_i.value = 1
        await FallingEdge(dut.clk)
        await FallingEdge(dut.clk)
        dut.stub_load_i.value = 0
        await FallingEdge(dut.clk)

    async def command(self, op, chan, cfg=None, start=None, shadow=None) -> SchedCmdItem:
        item = SchedCmdItem("cmd", op, chan, cfg, start, shadow)
        await SchedCmdSeq("seq", [item]).start(self.env.seqr)
        self.items.append(item)
        return item

    async def start_channel(self, k, start_idx, cfg=None, shadow=None, epoch_len=None,
                            **start_fields) -> SchedCmdItem:
        """START local channel k at start_idx; its band comes from cfg."""
        cfg = cfg or legal_cfg()
        self.chan_band[k] = cfg["band"] if cfg["band"] < self.nb else 0
        self.set_vector(self.dut.chan_band_i, self.chan_band, 1)
        if epoch_len is not None:
            self.epoch_len[k] = epoch_len
        start = {"start_idx": start_idx}
        start.update(start_fields)
        item = await self.command(CMD_START, self.chan(k), cfg, start, shadow or legal_shadow())
        if item.answer == "done":
            self.starts.append((item.answer_cycle, k, start_idx))
        return item

    def state(self, k: int) -> int:
        return (int(self.dut.chan_state_o.value) >> (3 * k)) & 7

    # ---- end-of-test checks --------------------------------------------------------------------
    def model_records(self) -> dict:
        """The reference model's inputs from the harness records of this run: STARTs at their
        channel RAM handshake (a START answered done without one was refused for its
        configuration), STOPs at their check cycle, loop updates, band runs, drain, park stops,
        write indices, slot ends and grants."""
        mon = self.env.monitor
        starts, cfg_errors, stops = [], [], []
        for item in self.items:
            k = item.chan // self.cfg["num_lanes"]
            if item.op == CMD_START and item.answer == "done":
                ram = [r for r in mon.ram if r["chan"] == item.chan and r["op"] == RAM_START
                       and item.taken_cycle <= r["cycle"] <= item.answer_cycle]
                if ram:
                    band = item.cfg.get("band", 0)
                    starts.append((ram[-1]["cycle"], k, item.start["start_idx"],
                                   band if band < self.nb else 0,
                                   int(item.cfg.get("loop_closed", 0))))
                else:
                    cfg_errors.append((item.answer_cycle - 1, k))
            elif item.op == CMD_STOP:
                stops.append((self.stop_check_cycle(item), k))
        return {"wr": mon.wr, "running": self.running_log, "decim": self.decim,
                "starts": starts, "cfg_errors": cfg_errors, "stops": stops,
                "updates": self.updates, "dones": mon.dones, "grants": mon.grants,
                "drain": self.drain_log, "park_stops": self.park_stops}

    def stop_check_cycle(self, item) -> int:
        """The cycle a STOP decided in: its check cycle (the one after its transfer), or, when
        a grant of its channel was offered between that cycle and its answer, the cycle after
        that offer. A command waits in its check while its channel is in the grant check
        (unit page, "Channel commands"), and a channel stopped before its grant was loaded is
        never loaded ("Selection and grant pipeline"): such a STOP met the slot in flight."""
        check = item.taken_cycle + 1
        offers = [g["offer"] for g in self.env.monitor.grants
                  if g["chan"] == item.chan and check <= g["offer"] <= item.answer_cycle]
        return max([check] + [o + 1 for o in offers])

    def reference(self) -> SchedRefModel:
        model = SchedRefModel(self.cfg, self.LANE_IDX)
        model.build(self.model_records())
        return model

    def check_common(self, check_model=True, check_edf=None):
        dut = self.dut
        assert int(dut.stub_errors_o.value) == 0, \
            f"the lane model saw {int(dut.stub_errors_o.value)} scheduler errors (see the log)"
        mon = self.env.monitor
        pulses = int(dut.granted_pulses_o.value)
        assert abs(pulses - len(mon.grants)) <= 1, \
            f"{pulses} slot_granted_o pulses for {len(mon.grants)} grants taken"
        # One slot in flight per channel: a channel is granted again only after its slot ended.
        last_grant = {}
        done_cycles = {}
        for d in mon.dones:
            done_cycles.setdefault(d["chan"], []).append(d["cycle"])
        count = {}
        for g in mon.grants:
            c = g["chan"]
            n = count.get(c, 0)
            if n:
                ends = done_cycles.get(c, [])
                assert len(ends) >= n and ends[n - 1] < g["offer"], \
                    f"channel {c} offered a grant at cycle {g['offer']} with a slot in flight " \
                    f"(granted at {last_grant[c]})"
            count[c] = n + 1
            last_grant[c] = g["cycle"]
        with open("sched_monitor.json", "w") as f:
            json.dump({"grants": mon.grants, "dones": mon.dones, "ram": mon.ram,
                       "states": mon.states, "wr": mon.wr, "records": {
                           k: v for k, v in self.model_records().items()
                           if k not in ("wr", "dones", "grants")}}, f)
        if check_edf is not None:
            check_model = check_edf
        assert check_model, "every scheduler test checks its grants against the model"
        model = self.reference()
        checker = SchedGrantChecker(self.cfg, self.LANE_IDX, self.gap_cycles)
        problems = checker.check(model, mon, self.now())
        kinds = {}
        for p in problems:
            kinds.setdefault(problem_kind(p), []).append(p)
        summary = [f"{kind}: {len(items)}, first: " + " | ".join(items[:3])
                   for kind, items in kinds.items()]
        assert not problems, f"{len(problems)} problems against the reference model " \
            f"({len(mon.grants)} grants):\n" + "\n".join(summary)
        self.logger.info(f"reference model: {len(mon.grants)} grants, {len(mon.dones)} slot "
                         f"ends, states and {len(mon.overruns)} overrun events agree")
        return model

    def samples_per_cycle(self, band: int) -> float:
        return SBUF_WORD_SAMPLES / self.wr_period[band] if self.wr_period[band] else 0.0
