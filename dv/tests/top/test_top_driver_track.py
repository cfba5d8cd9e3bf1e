"""acg_top closed loop brought up by the C driver of sw/ (wearable): the test's host sequences are
the driver's functions, run in bridged threads whose register accesses go through the AXI4-Lite
master and whose ring and descriptor accesses go to system memory (dv/fw).

Through the driver: identification and configuration (acg_init, checked against the
configuration), the block made idle (acg_quiet), port configuration and band start, finger
profile, loop parameters of every channel, the three coefficient sets designed by the driver
from Bn, T and the sample rate (acg_design_set; each (M, S) equal to the model's design of the
same profile), the epoch ring, channel START with the start code phase the driver refers from
the prompt finger to the earliest delay-line tap (acg_phase_from_prompt; within 16 units of
2^-32 chip of the test's own reference), channel states, a READ of one channel and STOP at the
end. The scenario is TopClosedLoopTest's: four GPS L1 C/A satellites, started 0.2 chip and 40 Hz
off; every epoch record in system memory equals the model chain's record bit for bit, and each
channel ends within 30 Hz of its Doppler and phase locked (prompt power in I at least four times
that in Q)."""

from __future__ import annotations

import ctypes as C
import math

import pyuvm
from cocotb.triggers import Timer

from env.top.top_track_base import PROMPT_TAP, TopTrackTestBase
from fw import acg_lib as L
from fw.driver_steps import DriverSteps
from ral import rdl_map

CHAN_IDLE = rdl_map.enum("chan_state_e")["ChanIdle"]
CHAN_RUNNING = rdl_map.enum("chan_state_e")["ChanRunning"]
PHASE_TOLERANCE = 16  # units of 2^-32 chip: the test's reference rounds the rate once more


@pyuvm.test()
class TopDriverTrackTest(DriverSteps, TopTrackTestBase):
    CHANNELS = (0, 1, 2, 3)
    CLOSED = True
    EPOCHS = 16
    SEED = 54
    CODE_ERR_CHIPS = 0.2
    FREQ_ERR_HZ = 40.0
    WATCHDOG_CYCLES = 20_000_000

    def connect_phase(self):
        super().connect_phase()
        self.connect_driver()

    # ---- Host steps through the driver ---------------------------------------------------------
    async def check_identification(self) -> None:
        await self.fw.init()
        await self.fw.quiet()
        dev = self.fw.dev
        for key in ("num_ports", "num_bands", "num_lanes", "num_fingers", "num_channels",
                    "lane_samples", "sbuf_comp_bits", "mcode_slots", "num_profiles",
                    "port_sample_bits"):
            assert getattr(dev, key) == self.cfg[key], \
                f"driver: {key} = {getattr(dev, key)}, configuration {self.cfg[key]}"
        assert 1 << dev.sbuf_words_log2 == self.cfg["sbuf_words"]

    def coef_sets(self) -> dict:
        """The driver's design of the three sets, which must equal the model's."""
        want = super().coef_sets()
        sets = {}
        for s, (design, length) in enumerate(((self.PULL_SET, 1), (self.TRACK_SET, 1),
                                              (self.LONG_SET, self.LONG_EPOCHS))):
            d = L.LoopDesign(bp=design["bp"], third=int(design.get("third", True)),
                             bf=design.get("bf", 0.0), fll_second=0, bc=design["bc"],
                             bc_second=0, t=self.epoch_s, length=length, fs_hz=self.BAND_HZ,
                             spacing=1.0)
            coefs = (L.Coef * 10)()
            L.check("acg_design_set", self.lib.acg_design_set(C.byref(d), coefs))
            got = [(c.mant, c.shift) for c in coefs]
            assert got == [tuple(x) for x in want[s][0]], \
                f"set {s}: driver design {got}, model {want[s][0]}"
            sets[s] = (got, want[s][1])
        self.report(f"driver: {len(sets)} coefficient sets designed, equal to the model's")
        return sets

    def nco_start(self, track, abs_sample: float, start_idx: int) -> None:
        """The test's start values (super), then the code phase recomputed by the driver from
        the prompt finger's phase."""
        super().nco_start(track, abs_sample, start_idx)
        sat = track.sat
        rate = sat.code_rate_hz() / self.BAND_HZ
        code_rate = track.shadow["code_rate"]
        prompt = (sat.code_phase_chips + rate * abs_sample + track.code_err_chips) % self.CODE_LEN
        prompt_fixed = int(math.floor(prompt * 2 ** 32)) % (self.CODE_LEN << 32)
        tap0 = self.lib.acg_phase_from_prompt(prompt_fixed, code_rate, PROMPT_TAP, 0,
                                              self.CODE_LEN)
        ref = (track.start["code_chip"] << 32) | track.start["code_frac"]
        period = self.CODE_LEN << 32
        diff = min((tap0 - ref) % period, (ref - tap0) % period)
        assert diff <= PHASE_TOLERANCE, f"channel {track.chan}: driver start phase " \
            f"{tap0:#x}, reference {ref:#x}"
        track.start["code_chip"] = tap0 >> 32
        track.start["code_frac"] = tap0 & 0xFFFF_FFFF

    # ---- Test ----------------------------------------------------------------------------------
    async def run_body(self):
        result = await self.run_tracking()
        rows = self.summary(result["tracks"])
        for row in rows:
            self.report(f"driver closed loop: channel {row['chan']}: {row['records']} records "
                        f"equal to the model, carrier error {row['carr_err_hz']:+.1f} Hz, "
                        f"prompt I/Q power {row['iq_ratio']:.1f}")
        for row in rows:
            assert abs(row["carr_err_hz"]) <= 30.0, f"channel {row['chan']}: carrier error " \
                f"{row['carr_err_hz']:+.1f} Hz after {row['records']} epochs"
            assert row["iq_ratio"] >= 4.0, f"channel {row['chan']}: prompt I/Q power " \
                f"{row['iq_ratio']:.1f}: not phase locked"
        status = L.ChanStatus()
        await self.fw.chan_read(result["tracks"][0].chan, C.byref(status))
        assert status.state == CHAN_RUNNING, f"READ: state {status.state}"
        for track in result["tracks"]:
            state = await self.host.chan_state(track.chan)
            assert state == CHAN_RUNNING, f"channel {track.chan}: state {state} before STOP"
            await self.host.stop_channel(track.chan)
        for track in result["tracks"]:
            # STOP takes effect at the channel's current slot end.
            for _ in range(100):
                state = await self.host.chan_state(track.chan)
                if state == CHAN_IDLE:
                    break
                await Timer(1, "us")
            assert state == CHAN_IDLE, f"channel {track.chan}: state {state} after STOP"
        self.report(f"driver: {self.fw.reg_accesses} register accesses, "
                    f"{self.fw.mem_bytes} memory bytes")
