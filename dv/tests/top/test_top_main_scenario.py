"""acg_top main scenario: the block end to end as an integrator first runs it. A composite of
GPS L1 C/A satellites (short codes, data bits, noise, 2-bit port codes) on RF port 0; the
register agent sets up the finger profile, the loop engine, the epoch ring with interrupt
coalescing and four closed-loop channels; the loops pull in and track. Every epoch record in
memory equals the model's; the epoch-ring interrupt is raised. The test prints a readable
summary: per channel the satellite, the records written, the carrier error, the phase-lock
indication (prompt I/Q power) and a C/N0 estimate from the prompt sums, and the lock status
byte of the records (0: the scenario leaves the lock unit on its reset parameters, which keep
every channel disabled)."""

import pyuvm

import acg_model
from env.top.top_track_base import TopTrackTestBase


@pyuvm.test()
class TopMainScenarioTest(TopTrackTestBase):
    CHANNELS = (0, 1, 2, 3)
    CLOSED = True
    EPOCHS = 16
    SEED = 54
    CODE_ERR_CHIPS = 0.2
    FREQ_ERR_HZ = 40.0
    WATCHDOG_CYCLES = 20_000_000

    async def run_body(self):
        result = await self.run_tracking()
        rows = self.summary(result["tracks"])
        nf = self.cfg["num_fingers"]
        lines = [f"main scenario ({self.cfg_name}, {len(rows)} channels, "
                 f"{self.rec_sb.records} records written)",
                 "  chan  doppler Hz  records  carr err Hz  I/Q power  locked  C/N0 dB-Hz  "
                 "lock byte"]
        for row, track in zip(rows, result["tracks"]):
            last = acg_model.unpack_epoch_record(self.rec_sb.got[track.chan][-1], nf)
            locked = "yes" if row["iq_ratio"] >= 4.0 and abs(row["carr_err_hz"]) <= 30 else "no"
            lines.append(f"  {row['chan']:4d}  {row['doppler_hz']:10.1f}  {row['records']:7d}  "
                         f"{row['carr_err_hz']:+11.1f}  {row['iq_ratio']:9.1f}  {locked:>6}  "
                         f"{row['cn0_dbhz']:10.1f}  {last['lock_status']:9d}")
        irq = self.env.irq.rises("irq_ring")
        lines.append(f"  epoch-ring interrupt rises: {irq}")
        self.report("\n".join(lines))
        assert irq >= 1, "the epoch-ring interrupt never rose"
        assert all(r["iq_ratio"] >= 4.0 for r in rows), "a channel is not phase locked"
