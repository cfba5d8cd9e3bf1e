"""acg_top epoch close to NCO write-back with every channel closing its epochs together
(requirements, "Targets at the main configuration": at most 1,500 core cycles per channel;
interfaces page, "Lock, C/N0 and bit-sync unit" and "Tracking-loop engine").

Scenario (dv/env/top/top_track_base.py) at the nominal core and bus clocks: eight GPS L1 C/A
satellites with 255-chip codes, all with the same code phase and Doppler, noise, on port 0,
played at 61.1 ns per sample (16.4 Msps, so that an epoch of 1,020 samples lasts about 25,500
core cycles and the lanes are busy well below half of the cycles), the band at D = 1. Every
channel of the configuration (handset 128, wearable 8) tracks one of the satellites in closed
loop (channel c on the satellite c mod 8), all started on the same band sample with the same
NCO words, so that every channel's epoch ends on the same sample and the lanes close the
epochs of all channels within one pass over them. The lock unit runs on its reset parameters.

A passive probe of the lanes' epoch output and loop-update ports (TopLoopProbe) stamps each
epoch's first offer at its lane and the handshake of the loop update that epoch produces
(target epoch + 2, same run generation) at the lane of the channel. Checked: every epoch the
channels close gets its update, none twice; at least half of the channels offer each epoch
within 1,500 cycles of its first offer (they close together); every epoch record in system
memory equals the model chain's record, so no update came late (a late one would flag the
epoch it missed). Prints `FIGURE loop_latency_top <worst> cycles target <=1500`, the worst
close-to-write-back time over every channel and epoch, with its median and the closing
spread."""

import statistics

import acg_model
import numpy as np
import pyuvm

from env.top.top_loop_probe import TopLoopProbe
from env.top.top_track_base import PRNS, TopTrackTestBase
from env.top.track import Track

TARGET_CYCLES = 1500
SATS = 8


@pyuvm.test()
class TopLoopLatencyTest(TopTrackTestBase):
    CHANNELS = tuple(range(128))
    CLOSED = True
    EPOCHS = 6
    SEED = 91
    AMPLITUDE = 0.4
    START_MARGIN = 4096
    WATCHDOG_CYCLES = 6_000_000

    def build_phase(self):
        super().build_phase()
        self.probe = TopLoopProbe("probe", self)

    def satellites(self, rng) -> list[Track]:
        """One code phase and Doppler for every satellite; channel c on satellite c mod 8."""
        phase = float(rng.uniform(0, self.CODE_LEN))
        doppler = float(rng.uniform(-3000, 3000))
        sats = []
        for k in range(SATS):
            chips = acg_model.gps_ca_chips(PRNS[k])[:self.CODE_LEN]
            sats.append(acg_model.Satellite(
                chips=chips, code_phase_chips=phase, doppler_hz=doppler,
                amplitude=self.AMPLITUDE, data_bits=rng.integers(0, 2, 64, dtype=np.uint8),
                bit_period_codes=self.BIT_CODES, carrier_phase_cycles=float(rng.uniform(0, 1))))
        chans = [c for c in self.CHANNELS if c < self.cfg["num_channels"]]
        return [Track(c, sats[k % SATS], self.CODE_ERR_CHIPS, self.FREQ_ERR_HZ)
                for k, c in enumerate(chans)]

    async def run_body(self):
        self.probe.start()
        result = await self.run_tracking()
        self.probe.stop()
        tracks = result["tracks"]
        assert not self.probe.duplicates, self.probe.duplicates[0]
        gens = {t.chan: self.host.gen[t.chan] for t in tracks}
        rows = [r for r in self.probe.latency() if gens.get(r[0]) == r[1]]
        closed = {}
        for chan, _, epoch, close, wb in rows:
            closed.setdefault(epoch, []).append(close)
        # Every epoch of the records required has been processed when the run ends.
        measured = [r for r in rows if r[2] < self.EPOCHS]
        missing = [r for r in measured if r[4] is None]
        assert not missing, f"{len(missing)} epochs without their loop update, first: " \
            f"channel {missing[0][0]} epoch {missing[0][2]} closed at cycle {missing[0][3]}"
        expected = len(tracks) * self.EPOCHS
        assert len(measured) == expected, f"{len(measured)} epochs closed, {expected} expected"
        spreads = []
        for epoch in range(self.EPOCHS):
            cycles = sorted(closed[epoch])
            together = sum(1 for c in cycles if c - cycles[0] <= TARGET_CYCLES)
            assert 2 * together >= len(tracks), f"epoch {epoch}: only {together} of " \
                f"{len(tracks)} channels closed within {TARGET_CYCLES} cycles of the first"
            spreads.append(cycles[-1] - cycles[0])
        lat = [wb - close for _, _, _, close, wb in measured]
        worst = max(lat)
        self.report(f"loop latency ({self.cfg_name}, {len(tracks)} channels, "
                    f"{len(measured)} epochs): median {statistics.median(lat):.0f}, worst "
                    f"{worst} core cycles; epochs closed within {max(spreads)} cycles of "
                    f"each other")
        self.report(f"FIGURE loop_latency_top {worst} cycles target <={TARGET_CYCLES}")
        assert worst <= TARGET_CYCLES, f"epoch close to NCO write-back {worst} cycles, " \
            f"target {TARGET_CYCLES}"
