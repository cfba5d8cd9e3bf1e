"""acg_top tracking capacity at the main configuration (requirements, "Targets at the main
configuration": 64 channels at 20.46 Msps and 64 at 4.092 Msps with 1 ms epochs, no overrun,
lanes busy at most 50 % of core cycles; epoch close to NCO write-back at most 1,500 core
cycles per channel).

Scenario, at the nominal clocks (sample 81.84 MHz, core 409.2 MHz, bus 400 MHz): noise on RF
ports 0 and 1 (2-bit codes); band 0 from port 0 at D = 4 (20.46 Msps, the L5/E5a band), band 1
from port 1 at D = 20 (4.092 Msps, the L1/E1 band); ports 2 and 3 are idle. 64 channels track
GPS L5 I5 codes (10,230 chips, 20,460 samples per 1 ms epoch) on band 0 and 64 track GPS L1 C/A
codes (1,023 chips, 4,092 samples) on band 1, each in closed loop with the loop engine and the
epoch-record DMA draining into system memory, every channel started a little ahead of its
band's writer at a random code phase (so its epochs end at random phases). Noise only: no loop
needs to lock for the load to be the target's.

Channel sets (+chan_set=NAME):
  balanced    band 0 on channels 0..63, band 1 on 64..127: each lane (c mod 2) carries 32 of
              each rate class, as the scheduler page's lane assignment asks of software;
  unbalanced  band 0 on the even channels, band 1 on the odd ones: lane 0 carries all 64
              channels at 20.46 Msps, lane 1 all 64 at 4.092 Msps (the scheduler page's
              unbalanced example, lane 0 about 40 %, lane 1 about 8 % plus overhead).

After every channel has run PULL_IN_MS, the block's own counters (region 0x06000: PERF_CTRL,
PERF_CYCLES, LANE_BUSY[l], LANE_SLOTS[l]) measure MEASURE_MS; LANE_LOAD[l] is read after every
65,536-cycle window of it and its mean compared with LANE_BUSY; with the lanes' clock gating
allowed (PWR_CG_EN), the fraction of core cycles each lane's clock was gated (PWR_GATED[l] /
PWR_CYCLES, power control page), target at least 50 %. Checked and printed as figures:
the busiest lane's LANE_BUSY / PERF_CYCLES, overruns (IRQ_STATUS bit 1, every CHAN_STATE
running, no record with the overrun flag), every epoch record a channel closes in the window
present in the ring (consecutive epoch indices, each epoch's start index equal to the previous
epoch's end index), time tags (start and end index) monotonic per channel, and the epoch close
to NCO write-back of every epoch closed in the window (passive probe of the lanes' ports,
TopLoopProbe)."""

from __future__ import annotations

import math
import time

import cocotb
import numpy as np
import pyuvm
from cocotb.triggers import Timer

import acg_model
from acg_model import loop as lm
from env.regs import regmap as rm
from env.top.record_collector import RecordCollector
from env.top.top_host import TopHost
from env.top.top_loop_probe import TopLoopProbe
from env.top.top_test_base import fe_model_args
from env.top.top_track_base import TopTrackTestBase
from env.top.track import Track

CORE_HZ = 409.2e6
BUSY_TARGET_PCT = 50.0
LATENCY_TARGET = 1500
CHANNELS_PER_BAND = 64
L5_CHIP_HZ = 10.23e6
L1_CHIP_HZ = 1.023e6
# Band b: (port, decimation code, band rate, code chips, chip rate).
BANDS = {0: (0, 2, 20.46e6, 10230, L5_CHIP_HZ), 1: (1, 5, 4.092e6, 1023, L1_CHIP_HZ)}
L5_PRNS = tuple(range(1, 11))
CA_PRNS = tuple(range(1, 33))
GATED_TARGET_PCT = 50.0      # lanes busy at most 50 %: their clocks gated at least the rest
# Power control (registers page, "Power control"): clock-gate enables and gated-cycle counters.
PWR_CTRL = 0x07000
PWR_CG_EN = 0x07010
PWR_CYCLES_LO = 0x07020
PWR_CG_EN_LANE0 = 8


def pwr_gated_lo(lane: int) -> int:
    return 0x07040 + 8 * lane


LOAD_TOL_PCT = 3.0           # LANE_LOAD mean against LANE_BUSY, percentage points
START_MARGIN = 256           # band samples between the write index and a channel's start


@pyuvm.test()
class TopCapacityTest(TopTrackTestBase):
    SEED = 77
    CLOSED = True            # the loop engine writes back every channel's NCO words
    PULL_IN_MS = 2.0
    MEASURE_MS = 2.0
    TAIL_MS = 0.3            # after the window: the records and loop updates of its last epochs
    WATCHDOG_CYCLES = 4_000_000   # 9.8 ms: set-up, starts, pull-in, window and the tail
    PROGRESS_NS = 100_000
    CODE_LEN = 1023          # the base's loop coefficient design for 1 ms epochs (L1 C/A)
    BAND_HZ = 4.092e6

    def build_phase(self):
        super().build_phase()
        self.probe = TopLoopProbe("probe", self)
        self.collector = RecordCollector("collector", self)
        self.chan_set = cocotb.plusargs.get("chan_set", "balanced")
        assert self.chan_set in ("balanced", "unbalanced"), f"+chan_set={self.chan_set}"
        self.measure_ms = float(cocotb.plusargs.get("measure_ms", self.MEASURE_MS))
        self.pull_in_ms = float(cocotb.plusargs.get("pull_in_ms", self.PULL_IN_MS))
        self.tail_ms = float(cocotb.plusargs.get("tail_ms", self.TAIL_MS))
        self.start_margin = int(cocotb.plusargs.get("start_margin", START_MARGIN))

    def connect_phase(self):
        # The records go to the collector (checked by their fields), not to the model's
        # scoreboard of the base: the input is noise.
        self.ring_host.regs = self.env.regs
        self.ring_host.mem = self.env.mem
        self.ring_host.ap.connect(self.collector.analysis_export)
        if self.acks is not None:
            self.env.mem.ap.connect(self.acks.export.analysis_export)
            self.ring_host.acks = self.acks
        self.host = TopHost(self.env.regs)

    # ---- Scenario ------------------------------------------------------------------------------
    def band_of(self, chan: int) -> int:
        if self.chan_set == "balanced":
            return 0 if chan < CHANNELS_PER_BAND else 1
        return chan % 2

    def loop_params(self, track: Track) -> dict:
        prm = super().loop_params(track)
        band = self.band_of(track.chan)
        prm.update(band=band, ratio=lm.RATIO_L5 if band == 0
                   else lm.RATIO_L1)
        return prm

    def make_tracks(self) -> list[Track]:
        tracks = []
        for chan in range(self.cfg["num_channels"]):
            tracks.append(Track(chan, None, 0.0, 0.0))
        return tracks

    def channel_words(self, track: Track, start_idx: int, rng) -> None:
        band = self.band_of(track.chan)
        _, _, fs, chips, chip_hz = BANDS[band]
        k = track.chan // 2
        if band == 0:
            gen = dict(acg_model.gps_l5_i5_gen_cfg(L5_PRNS[k % len(L5_PRNS)]))
        else:
            gen = dict(acg_model.gps_ca_gen_cfg(CA_PRNS[k % len(CA_PRNS)]))
        gen["code_len"] = chips
        track.cfg = acg_model.make_chan_cfg(gen, band=band, epoch_periods=1, loop_closed=1)
        rate = chip_hz / fs
        # A random code phase: the first (partial) epoch ends at a random point of the code
        # period, so the channels' epochs end at random phases (START seeks the LFSR there).
        track.start = {"start_idx": start_idx, "code_chip": int(rng.integers(0, chips)),
                       "code_frac": int(rng.integers(0, 1 << 32)), "sec_idx": 0,
                       "period_idx": 0, "carr_phase": int(rng.integers(0, 1 << 32))}
        dopp = float(rng.uniform(-3000, 3000))
        track.shadow = {"code_rate": int(round(rate * 2 ** 32)),
                        "carr_rate": int(round(dopp / fs * 2 ** 32)) & 0xFFFFFFFF,
                        "profile": 0, "tap_spacing": 0}

    # ---- Run -----------------------------------------------------------------------------------
    async def progress(self):
        """Simulated time against wall-clock time, every PROGRESS_NS (plans the run time)."""
        wall0 = time.monotonic()
        while True:
            await Timer(self.PROGRESS_NS, "ns")
            now = cocotb.utils.get_sim_time("ns")
            wall = max(time.monotonic() - wall0, 1e-9)
            self.report(f"progress: {now / 1e3:.0f} us simulated in {wall:.0f} s "
                        f"({now / 1e3 / wall:.2f} us/s)")

    async def run_body(self):
        cocotb.start_soon(self.progress())
        regs = self.env.regs
        rng = np.random.default_rng(self.SEED)
        tracks = self.make_tracks()
        engine = lm.LoopEngine(self.cfg_name)
        await self.check_identification()
        await self.set_up_host(tracks, engine)
        # The lanes' clocks may be gated between slots.
        lane_bits = ((1 << self.cfg["num_lanes"]) - 1) << PWR_CG_EN_LANE0
        await regs.write(PWR_CG_EN, lane_bits)
        # Noise on the two ports for the whole run.
        total_ms = self.pull_in_ms + self.measure_ms + self.tail_ms + 0.9
        n = int(total_ms * 1e-3 * 81.84e6)
        plays = []
        for band, (port, dcode, _fs, _c, _r) in BANDS.items():
            x = acg_model.composite([], 81.84e6, n, 1.0, self.SEED + band)
            i_codes, q_codes = acg_model.quantize_signmag(
                x, 2, 1.0, port_bits=self.cfg["port_sample_bits"])
            fe = fe_model_args(fmt=0, decim=dcode, shift=8)
            _result, task = await self.start_and_play(band, port, fe, i_codes, q_codes,
                                                      wait_done=False, min_words=1)
            plays.append(task)
        t_start = cocotb.utils.get_sim_time("ns")
        for track in tracks:
            band = self.band_of(track.chan)
            wr = await regs.read48(rm.band_reg(band, rm.WR_IDX_LO))
            start_idx = (wr + self.start_margin) // 64 * 64
            self.channel_words(track, start_idx, rng)
            await self.host.start_channel(track.chan, track.cfg, track.start, track.shadow)
        t_started = cocotb.utils.get_sim_time("ns")
        self.report(f"capacity ({self.chan_set}): 128 channels started in "
                    f"{(t_started - t_start) / 1e3:.1f} us")
        await Timer(int(self.pull_in_ms * 1e6), "ns")
        # Measurement window.
        await regs.write(rm.PERF_CTRL, 0b10)
        await regs.write(PWR_CTRL, 1)
        self.probe.start()
        w0 = [await regs.read48(rm.band_reg(b, rm.WR_IDX_LO)) for b in BANDS]
        await regs.write(rm.PERF_CTRL, 0b01)
        t0 = cocotb.utils.get_sim_time("ns")
        # LANE_LOAD[l] of every completed 65,536-cycle window of the measurement.
        loads = [[] for _ in range(self.cfg["num_lanes"])]
        window_ns = rm.LANE_LOAD_WINDOW * self.tb_cfg.core_ps / 1e3
        end_ns = t0 + self.measure_ms * 1e6
        while cocotb.utils.get_sim_time("ns") + window_ns <= end_ns:
            await Timer(int(window_ns), "ns")
            for lane in range(self.cfg["num_lanes"]):
                loads[lane].append(await regs.read(rm.lane_load(lane)))
        rest = end_ns - cocotb.utils.get_sim_time("ns")
        if rest > 0:
            await Timer(int(rest), "ns")
        await regs.write(rm.PERF_CTRL, 0b00)
        t1 = cocotb.utils.get_sim_time("ns")
        w1 = [await regs.read48(rm.band_reg(b, rm.WR_IDX_LO)) for b in BANDS]
        pwr_cycles = await regs.read48(PWR_CYCLES_LO)
        gated = [await regs.read48(pwr_gated_lo(lane)) for lane in range(self.cfg["num_lanes"])]
        cycles = await regs.read(rm.PERF_CYCLES)
        busy = [await regs.read(rm.lane_busy(lane)) for lane in range(self.cfg["num_lanes"])]
        slots = [await regs.read(rm.lane_slots(lane)) for lane in range(self.cfg["num_lanes"])]
        # Let the records of the window's last epochs (and their loop updates) arrive.
        await Timer(int(self.tail_ms * 1e6), "ns")
        self.probe.stop()
        await self.ring_host.poll_once()
        irq = await regs.read(rm.IRQ_STATUS)
        states = {}
        for w in range(self.cfg["num_channels"] // 8):
            word = await regs.read(rm.chan_state(w))
            for c in range(8):
                states[8 * w + c] = (word >> (4 * c)) & 0xF
        self.check_lane_load(loads, busy, cycles)
        self.check_gated(gated, pwr_cycles, busy)
        self.check_and_report(cycles, busy, slots, t0, t1, w0, w1, irq, states,
                              self.collector.records)
        assert not self.collector.other_types, f"{self.collector.other_types} records of " \
            f"another type on the epoch ring"
        for task in plays:
            task.cancel()

    def check_gated(self, gated, pwr_cycles, busy) -> None:
        """Fraction of core cycles each lane's clock was gated (power page, "Clock gates":
        PWR_GATED[l] / PWR_CYCLES), read right after the window (PWR_CYCLES runs on)."""
        name = "capacity" if self.chan_set == "balanced" else "capacity_unbal"
        pct = [100.0 * g / pwr_cycles for g in gated]
        for lane, value in enumerate(pct):
            self.report(f"  lane {lane}: clock gated {value:.1f} % of {pwr_cycles} cycles")
            assert gated[lane] + busy[lane] <= pwr_cycles, \
                f"lane {lane}: {gated[lane]} gated and {busy[lane]} busy cycles in {pwr_cycles}"
        self.report(f"FIGURE {name}_lane_gated_min {min(pct):.1f} % target "
                    f">={GATED_TARGET_PCT:.0f}")
        assert min(pct) >= GATED_TARGET_PCT, f"lane clock gated {min(pct):.1f} % of the cycles"

    def check_lane_load(self, loads, busy, cycles) -> None:
        """LANE_LOAD (scheduler page, "Lane load register": busy cycles of the last completed
        65,536-cycle window) averaged over the windows read in the measurement, against
        LANE_BUSY / PERF_CYCLES of the same span; the first window read may begin before the
        span and the span's last part is in no window read, hence LOAD_TOL_PCT."""
        for lane, values in enumerate(loads):
            assert len(values) >= 2, f"lane {lane}: only {len(values)} LANE_LOAD windows"
            assert all(0 <= v <= rm.LANE_LOAD_WINDOW for v in values), \
                f"lane {lane}: LANE_LOAD values {values} beyond the window"
            mean = 100.0 * sum(values) / len(values) / rm.LANE_LOAD_WINDOW
            measured = 100.0 * busy[lane] / cycles
            self.report(f"  lane {lane}: LANE_LOAD mean {mean:.2f} % over {len(values)} windows "
                        f"(min {100 * min(values) / rm.LANE_LOAD_WINDOW:.2f}, max "
                        f"{100 * max(values) / rm.LANE_LOAD_WINDOW:.2f}), LANE_BUSY "
                        f"{measured:.2f} %")
            assert abs(mean - measured) <= LOAD_TOL_PCT, \
                f"lane {lane}: LANE_LOAD mean {mean:.2f} %, LANE_BUSY {measured:.2f} %"

    def check_and_report(self, cycles, busy, slots, t0, t1, w0, w1, irq, states, records):
        nl = self.cfg["num_lanes"]
        window_cycles = (t1 - t0) * 1e-9 * CORE_HZ
        # PERF_CYCLES counts the enabled window: it must agree with the simulated time.
        assert abs(cycles - window_cycles) <= 0.01 * window_cycles + 64, \
            f"PERF_CYCLES {cycles}, window {window_cycles:.0f} core cycles"
        busy_pct = [100.0 * b / cycles for b in busy]
        lines = [f"capacity ({self.chan_set}): window {cycles} core cycles "
                 f"({cycles / CORE_HZ * 1e3:.3f} ms)"]
        for lane in range(nl):
            lines.append(f"  lane {lane}: busy {busy[lane]} cycles ({busy_pct[lane]:.1f} %), "
                         f"{slots[lane]} slots")
        # Overruns.
        not_running = {c: s for c, s in states.items() if s != 2}
        flagged = [(c, r["epoch_idx"]) for c, recs in records.items() for _, r in recs
                   if r["flags"] & (1 << 5)]
        overruns = len(not_running) + len(flagged) + int(bool(irq & rm.IRQ_CHAN_OVERRUN))
        # Records of the window: every epoch a channel closed with its end in the window.
        missing = 0
        tag_errors = 0
        closed = 0
        problems = []
        for chan in range(self.cfg["num_channels"]):
            band = self.band_of(chan)
            recs = [r for _, r in records.get(chan, [])]
            if not recs:
                missing += 1
                problems.append(f"channel {chan}: no record")
                continue
            for a, b in zip(recs, recs[1:]):
                if b["epoch_idx"] != a["epoch_idx"] + 1:
                    missing += max(1, b["epoch_idx"] - a["epoch_idx"] - 1)
                    problems.append(f"channel {chan}: epoch {a['epoch_idx']} then "
                                    f"{b['epoch_idx']}")
                if b["start_idx"] != a["end_idx"] or b["start_idx"] <= a["start_idx"]:
                    tag_errors += 1
                    problems.append(f"channel {chan} epoch {b['epoch_idx']}: start "
                                    f"{b['start_idx']}, previous end {a['end_idx']}")
            for r in recs:
                if r["end_idx"] <= r["start_idx"]:
                    tag_errors += 1
                    problems.append(f"channel {chan} epoch {r['epoch_idx']}: end {r['end_idx']}"
                                    f" not after start {r['start_idx']}")
            in_window = [r for r in recs if w0[band] < r["end_idx"] <= w1[band]]
            closed += len(in_window)
            # An epoch is at most its nominal length plus 1 %: the window holds at least this.
            epoch = BANDS[band][2] / 1000
            want = math.floor((w1[band] - w0[band]) / (1.01 * epoch)) - 1
            if len(in_window) < want:
                missing += want - len(in_window)
                problems.append(f"channel {chan}: {len(in_window)} records end in the window, "
                                f"at least {want} expected")
            if recs[-1]["end_idx"] < w1[band] - epoch * 1.01:
                missing += 1
                problems.append(f"channel {chan}: last record ends at {recs[-1]['end_idx']}, "
                                f"the window at {w1[band]}")
        # Epoch close to NCO write-back over the epochs closed in the window.
        gens = {c: self.host.gen[c] for c in range(self.cfg["num_channels"])}
        rows = [r for r in self.probe.latency() if gens.get(r[0]) == r[1]]
        cycle0 = int(t0 * 1e3) // self.tb_cfg.core_ps
        cycle1 = int(t1 * 1e3) // self.tb_cfg.core_ps
        lat_rows = [r for r in rows if cycle0 <= r[3] <= cycle1]
        no_update = [r for r in lat_rows if r[4] is None]
        lat = [r[4] - r[3] for r in lat_rows if r[4] is not None]
        worst = max(lat) if lat else None
        lines.append(f"  {closed} epoch records end in the window; {len(lat_rows)} epochs closed "
                     f"at the lanes, {len(no_update)} without a loop update; overrun signs "
                     f"{overruns} (channels not running {len(not_running)}, flagged records "
                     f"{len(flagged)}, IRQ_STATUS {irq:#x})")
        lines.extend("  " + p for p in problems[:10])
        self.report("\n".join(lines))
        name = "capacity" if self.chan_set == "balanced" else "capacity_unbal"
        self.report(f"FIGURE {name}_lane_busy_max {max(busy_pct):.1f} % "
                    f"target <={BUSY_TARGET_PCT:.0f}")
        self.report(f"FIGURE {name}_overruns {overruns} count target ==0")
        self.report(f"FIGURE {name}_records_missing {missing} count target ==0")
        self.report(f"FIGURE {name}_tag_errors {tag_errors} count target ==0")
        self.report(f"FIGURE {name}_loop_latency_max "
                    f"{worst if worst is not None else 'none'} cycles target <={LATENCY_TARGET}")
        assert max(busy_pct) <= BUSY_TARGET_PCT, f"lane busy {max(busy_pct):.1f} %"
        assert overruns == 0, f"overrun: {not_running or flagged or hex(irq)}"
        assert missing == 0, f"{missing} epoch records missing: {problems[:3]}"
        assert tag_errors == 0, f"{tag_errors} time-tag errors: {problems[:3]}"
        assert lat_rows and not no_update, f"{len(no_update)} of {len(lat_rows)} epochs " \
            f"without a loop update"
        assert worst <= LATENCY_TARGET, f"epoch close to NCO write-back {worst} cycles"


