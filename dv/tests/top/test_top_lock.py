"""acg_top lock, C/N0 and bit synchronization end to end (lock unit page; interfaces page,
"Lock, C/N0 and bit-sync unit"; registers page, IRQ_STATUS bit 24).

Scenario (dv/env/top/top_track_base.py): four GPS L1 C/A satellites with 255-chip codes (epochs
of one code period, about 249 us) at 41, 42, 44 and 45 dB-Hz, each with random data bits of
BIT_CODES = 4 code periods (a shortened bit, so that a round of the energy search is four
epochs), complex Gaussian noise of deviation 2 quantized to 2 bits (the magnitude threshold at
one deviation) on port 0 at the band rate. Four closed-loop channels start 0.1 chip and 30 Hz
off, for 80 epochs. The lock unit is programmed through the 0x0B000 window: each channel
enabled with the energy search (mode 1), prompt finger 1 with the shift its noise asks for
(unit page, "Prompt"), M = L = 4 and the cn0_ofs of the epoch length, no false-lock detection;
globally LP = 10, A = 2, BS = 2, CM = 3 and NCONF = 2 (a decision within the short run; the
others at reset); LOCK_IEN holds channels 0..2 (channel 3's changes set its LOCK_CHG bit and
raise no event) and IRQ_ENABLE bit 24 is set. The loop engine's profile follows the
optimistic lock (lock_sel 1): pull-in until it is declared, tracking (a third-order 250 Hz
PLL), and after bit sync the long set, coherent over the unit's four-epoch symbols (150 Hz).

Checked:
* every epoch record equals the model chain's record bit for bit (lane, lock unit, loop
  engine, packing): the lock status, C/N0 and symbol fields are the lock model's;
* lock-change interrupt: irq_lock_o rises after the channels start; at each rise the host
  clears IRQ_STATUS bit 24, reads LOCK_CHG (only started channels' bits), writes the enabled
  channels' bits back and reads LOCK_STAT, whose byte of each channel must be a status the
  model gives the channel at an epoch no earlier than the one the previous read matched; the
  interrupt rises again for later changes (at least twice in all); at the end, with no epoch
  left, LOCK_STAT holds each channel's last record's status, a clear leaves LOCK_CHG with
  channel 3's bit only, IRQ_STATUS bit 24 clear and irq_lock_o low;
* phase and code lock: the pessimistic lock declared at some epoch; the optimistic and code
  lock, C/N0 valid and bit sync set in each channel's last record, no false lock;
* C/N0: the last record's estimate against the floating-point narrowband-wideband estimate
  (acg_indep.lock_float.cn0_nwpr) of the same prompts over the whole bits after the bit edge
  settled, within three standard deviations of the two estimates (from the blocks' spread of
  the power ratio), and against the signal's C/N0 less the 2-bit quantization loss (computed
  for the Gaussian noise and the quantizer's threshold) within three standard deviations of
  the unit's estimate, less up to 2 dB of implementation loss;
* bit sync: bit sync (status bit 4) is reached; from the last move of the bit edge on (a
  later stable decision moves it, unit page) the symbol end is set on exactly the epochs that
  end a transmitted bit (the satellite's code period count at the epoch); every valid
  symbol's hard decision is the transmitted bit, all with one sign (the Costas loop's 180
  degree ambiguity), at least six per channel.

In the model chain this scenario passed on 48 channels of twelve seeds other than the test's
(the stream offset of a run moves the noise against the epochs, so a run is one more draw).
"""

from __future__ import annotations

import math

import cocotb
import numpy as np
import pyuvm
from cocotb.triggers import ClockCycles, RisingEdge

import acg_model
from acg_indep import lock_float as lf
from acg_model import lock as lkm
from env.regs import regmap as rm
from env.top.top_track_base import TopTrackTestBase

CN0_SIGMAS = 3.0       # tolerances in standard deviations of the estimates
IMPL_LOSS_DB = 2.0     # losses below the quantized signal's C/N0 allowed for (code tracking,
                       # sample timing of the replica, the carrier table)
MIN_SYMBOLS = 6
IEN_CHANNELS = (0, 1, 2)


def quantization_loss_db(threshold: float) -> float:
    """SNR loss of the 2-bit sign/magnitude quantizer (levels +-1, +-3, the magnitude bit set
    beyond threshold, in noise deviations) on a signal far below Gaussian noise:
    D = E[x q(x)]^2 / E[q(x)^2] for unit-variance x."""
    tail = math.erfc(threshold / math.sqrt(2.0))           # P(|x| > threshold)
    exq = math.sqrt(2.0 / math.pi) * (1.0 + 2.0 * math.exp(-threshold ** 2 / 2.0))
    eq2 = 1.0 + 8.0 * tail
    return -10.0 * math.log10(exq ** 2 / eq2)


@pyuvm.test()
class TopLockTest(TopTrackTestBase):
    CHANNELS = (0, 1, 2, 3)
    CN0_DBHZ = (41.0, 42.0, 44.0, 45.0)
    CLOSED = True
    EPOCHS = 80
    NOISE_SIGMA = 2.0
    BIT_CODES = 4
    LONG_EPOCHS = 4
    CODE_ERR_CHIPS = 0.1
    FREQ_ERR_HZ = 30.0
    SEED = 81
    LOCK_SEL = 1
    BS = 2
    CM = 3
    NCONF = 2
    CN0_A = 2
    LOCK_K1 = 1619
    PULL_SET = dict(bp=250.0, third=True, bf=60.0, bc=40.0)
    TRACK_SET = dict(bp=250.0, third=True, bc=20.0)
    LONG_SET = dict(bp=150.0, third=True, bc=10.0)
    WATCHDOG_CYCLES = 60_000_000

    def build_phase(self):
        super().build_phase()
        self.irq_reads = []            # (LOCK_CHG, LOCK_STAT bytes) at each interrupt
        self.stat_index = {}           # channel -> model epoch its last LOCK_STAT byte matched

    # ---- Scenario ------------------------------------------------------------------------
    def amplitude(self, k: int) -> float:
        """A^2 / (2 sigma^2) = C/N0 / fs per band sample (the port runs at the band rate)."""
        cn0 = self.CN0_DBHZ[k % len(self.CN0_DBHZ)]
        return math.sqrt(2.0 * self.NOISE_SIGMA ** 2 * 10.0 ** (cn0 / 10.0) / self.BAND_HZ)

    def prompt_shift(self) -> int:
        """ps of the unit page's example for the prompt's noise deviation: the accumulator of
        N samples of mean stored power P (both components) times the carrier table's 63 has a
        deviation of 63 sqrt(N P / 2) per component. The 2-bit codes at a threshold of one
        deviation store levels +-1, +-3 (mean power 2 x 3.54): about 3,800, shift 3."""
        tail = math.erfc(1.0 / math.sqrt(2.0))
        power = 2.0 * (1.0 + 8.0 * tail)
        sigma = 63.0 * math.sqrt(self.epoch_samples * power / 2.0)
        return lkm.prompt_shift_for(sigma)

    def loop_params(self, track) -> dict:
        prm = super().loop_params(track)
        prm.update(lock_sel=self.LOCK_SEL)
        return prm

    def lock_params(self, track) -> dict:
        return dict(enable=1, fl_en=0, fl_auto=0, mode=1, fp=1, ps=self.prompt_shift(),
                    win=self.BIT_CODES, sym_len=self.BIT_CODES, sym_ofs=0,
                    cn0_ofs=lkm.cn0_ofs_for(self.epoch_s), corr=0)

    def lock_globals(self) -> dict:
        return {lkm.REG_LOCK_K1: self.LOCK_K1,
                lkm.REG_LOCK_CNT: 10 | 240 << 16,                   # LP 10, LO 240
                lkm.REG_CN0_CFG: self.CN0_A | 4 << 8,               # CN0_MIN 4
                lkm.REG_BSYNC_CFG: self.BS | self.CM << 4 | self.NCONF << 8}

    async def set_up_host(self, tracks, engine) -> None:
        await super().set_up_host(tracks, engine)
        ien = sum(1 << c for c in IEN_CHANNELS)
        await self.host.write_lock_reg(lkm.REG_LOCK_IEN, ien)
        assert await self.host.read_lock_reg(lkm.REG_LOCK_IEN) == ien, "LOCK_IEN read back"
        await self.env.regs.write(rm.IRQ_STATUS, rm.IRQ_LOCK)
        await self.env.regs.write(rm.IRQ_ENABLE, rm.IRQ_RING_EPOCH | rm.IRQ_ERROR_MASK
                                  | rm.IRQ_LOCK)
        assert int(self.dut.irq_lock_o.value) == 0, "irq_lock_o high before any channel ran"
        self.irq_task = cocotb.start_soon(self.lock_irq_host())

    # ---- Interrupt host --------------------------------------------------------------------
    async def clear_lock_irq(self) -> tuple[int, int]:
        """The unit page's host sequence: clear IRQ_STATUS bit 24, read LOCK_CHG, write the
        enabled channels' bits back, read LOCK_STAT. Returns (LOCK_CHG, LOCK_STAT[0])."""
        await self.env.regs.write(rm.IRQ_STATUS, rm.IRQ_LOCK)
        chg = await self.host.read_lock_reg(lkm.REG_LOCK_CHG)
        await self.host.write_lock_reg(lkm.REG_LOCK_CHG, chg & sum(1 << c for c in IEN_CHANNELS))
        stat = await self.host.read_lock_reg(lkm.REG_LOCK_STAT)
        return chg, stat

    async def lock_irq_host(self) -> None:
        while True:
            if not int(self.dut.irq_lock_o.value):
                await RisingEdge(self.dut.irq_lock_o)
            chg, stat = await self.clear_lock_irq()
            self.irq_reads.append((chg, stat))
            await ClockCycles(self.dut.clk_core_o, 4)

    def check_stat_read(self, tracks, chg: int, stat: int) -> None:
        started = sum(1 << t.chan for t in tracks)
        assert chg and not chg & ~started, f"LOCK_CHG {chg:#x} at an interrupt (channels " \
            f"{started:#x} started)"
        for t in tracks:
            byte = (stat >> (8 * t.chan)) & 0xFF
            seq = [0] + [int(info["status"]) for info in t.locks]
            last = self.stat_index.get(t.chan, 0)
            later = [j for j in range(last, len(seq)) if seq[j] == byte]
            assert later, f"channel {t.chan}: LOCK_STAT byte {byte:#04x} is not a status the " \
                f"model gives the channel from epoch {last - 1} on"
            self.stat_index[t.chan] = later[0]

    # ---- Truth of the signal ---------------------------------------------------------------
    def code_period(self, track, n: float) -> int:
        """The satellite's code period count at band sample n (prompt-aligned)."""
        sat = track.sat
        played = self.played_offset + n                     # the port runs at the band rate
        phase = sat.code_phase_chips + sat.code_rate_hz() / self.BAND_HZ * played
        return int(math.floor(phase / self.CODE_LEN))

    def truth_bits(self, track) -> list[tuple[bool, int]]:
        """Per model epoch: (the epoch ends a data bit, the bit the epoch lies in)."""
        out = []
        for ep in track.epochs:
            period = self.code_period(track, (int(ep["start_idx"]) + int(ep["end_idx"])) / 2)
            bit = int(track.sat.data_bits[(period // self.BIT_CODES) % len(track.sat.data_bits)])
            out.append(((period + 1) % self.BIT_CODES == 0, bit))
        return out

    def cn0_deviations(self, ratios, m: int) -> tuple[float, float]:
        """Standard deviations (dB) of the floating-point estimate over these blocks and of
        the unit's smoothed estimate, from the blocks' spread of the power ratio NP: the
        estimate is 10 log10((mu - 1) / (m - mu) / T), whose slope in mu is
        10 / ln 10 (1 / (mu - 1) + 1 / (m - mu)); the mean of K blocks has the variance
        var(NP) / K, the unit's smoothing by 2^-A that of var(NP) 2^-A / (2 - 2^-A)."""
        mu = float(np.mean(ratios))
        slope = 10.0 / math.log(10.0) * (1.0 / (mu - 1.0) + 1.0 / (m - mu))
        sd = float(np.std(ratios, ddof=1))
        alpha = 2.0 ** -self.CN0_A
        return slope * sd / math.sqrt(len(ratios)), slope * sd * math.sqrt(alpha / (2 - alpha))

    def truth_cn0(self, k: int) -> float:
        return self.CN0_DBHZ[k % len(self.CN0_DBHZ)] - quantization_loss_db(1.0)

    # ---- Run -------------------------------------------------------------------------------
    async def run_body(self):
        assert self.DECIM_CODE == 0 and self.CODE_BITS == 2
        result = await self.run_tracking()
        tracks = result["tracks"]
        await self.ring_host.poll_once()
        self.rec_sb.final_check()
        nf = self.cfg["num_fingers"]
        for chg, stat in self.irq_reads:
            self.check_stat_read(tracks, chg, stat)
        # Final state: no epoch left in the design.
        stat = await self.host.read_lock_reg(lkm.REG_LOCK_STAT)
        for t in tracks:
            last = acg_model.unpack_epoch_record(self.rec_sb.got[t.chan][-1], nf)
            byte = (stat >> (8 * t.chan)) & 0xFF
            assert byte == last["lock_status"], f"channel {t.chan}: LOCK_STAT {byte:#04x}, " \
                f"last record ({len(self.rec_sb.got[t.chan])}) {last['lock_status']:#04x}"
        self.irq_task.cancel()
        await self.clear_lock_irq()
        chg = await self.host.read_lock_reg(lkm.REG_LOCK_CHG)
        assert chg == 1 << 3, f"LOCK_CHG {chg:#x} after the last clear: only channel 3's " \
            "bit (not enabled, never cleared) should stay"
        await ClockCycles(self.dut.clk_core_o, 8)
        status = await self.env.regs.read(rm.IRQ_STATUS)
        assert not status & rm.IRQ_LOCK and int(self.dut.irq_lock_o.value) == 0, \
            f"IRQ_STATUS {status:#x}, irq_lock_o {int(self.dut.irq_lock_o.value)} after the clear"
        rises = self.env.irq.rises("irq_lock")
        assert rises >= 2 and len(self.irq_reads) >= 2, \
            f"irq_lock_o rose {rises} times ({len(self.irq_reads)} served)"
        lines = [f"lock ({self.cfg_name}): irq_lock_o rose {rises} times"]
        for k, t in enumerate(tracks):
            lines.append(self.check_channel(k, t, nf))
        self.report("\n".join(lines))

    def check_channel(self, k: int, t, nf: int) -> str:
        recs = [acg_model.unpack_epoch_record(r, nf) for r in self.rec_sb.got[t.chan]]
        n = len(recs)
        last = recs[-1]
        want = lkm.ST_OPT | lkm.ST_CODE | lkm.ST_CN0_VALID | lkm.ST_SYNC
        assert last["lock_status"] & (want | lkm.ST_FALSE) == want, \
            f"channel {t.chan}: lock status {last['lock_status']:#04x} in its last record"
        pess = [r["epoch_idx"] for r in recs if r["lock_status"] & lkm.ST_PESS]
        assert pess, f"channel {t.chan}: no pessimistic phase lock in {n} epochs"
        sync = [r["epoch_idx"] for r in recs if r["lock_status"] & lkm.ST_SYNC][0]
        # Symbol timing and symbols against the transmitted bits, from the last move of the
        # bit edge on (a stable decision for another bin moves it, unit page).
        truth = self.truth_bits(t)[:n]
        ends = [e for e in range(sync + 1, n) if recs[e]["sym_end"]]
        assert ends, f"channel {t.chan}: no symbol end after bit sync at epoch {sync}"
        moves = [e for a, e in zip(ends, ends[1:]) if (e - a) % self.BIT_CODES]
        settled = moves[-1] if moves else ends[0]
        signs = set()
        symbols = 0
        for e in range(settled, n):
            end, bit = truth[e]
            r = recs[e]
            assert r["sym_end"] == int(end), f"channel {t.chan} epoch {e}: sym_end " \
                f"{r['sym_end']}, the epoch {'ends' if end else 'does not end'} a bit " \
                f"(bit sync at epoch {sync}, edge settled at epoch {settled})"
            if r["sym_valid"]:
                signs.add(r["sym_bit"] ^ bit)
                symbols += 1
        assert len(signs) == 1 and symbols >= MIN_SYMBOLS, f"channel {t.chan}: {symbols} " \
            f"valid symbols from epoch {settled} (bit sync at epoch {sync}), decisions " \
            f"against the bits: {'one sign' if len(signs) == 1 else 'both signs'}"
        # C/N0 against the floating-point estimate and the signal.
        fp = self.lock_params(t)["fp"]
        first = next(e for e in range(settled, n) if truth[e - 1][0])
        ip = np.array([float(ep["acc_i"][fp]) for ep in t.epochs[:n]])
        qp = np.array([float(ep["acc_q"][fp]) for ep in t.epochs[:n]])
        m = self.BIT_CODES
        ref = lf.cn0_nwpr(ip, qp, m=m, t=self.epoch_s, start=first)
        ratios = lf.narrow_wide_ratios(ip, qp, m=m, start=first)
        sd_ref, sd_unit = self.cn0_deviations(ratios, m)
        got = last["cn0"] / 256.0
        truth_db = self.truth_cn0(k)
        tol_ref = CN0_SIGMAS * math.hypot(sd_ref, sd_unit)
        tol_truth = CN0_SIGMAS * sd_unit
        assert abs(got - ref) <= tol_ref and \
            -IMPL_LOSS_DB - tol_truth <= got - truth_db <= tol_truth, \
            f"channel {t.chan}: C/N0 {got:.2f} dB-Hz, floating-point estimate {ref:.2f} " \
            f"(tolerance {tol_ref:.2f} dB), signal {truth_db:.2f} (tolerance -{IMPL_LOSS_DB} " \
            f"- {tol_truth:.2f}, +{tol_truth:.2f} dB)"
        return (f"  channel {t.chan}: {n} records equal to the model, pessimistic lock from "
                f"epoch {pess[0]}, bit sync at epoch {sync} ({len(moves)} edge moves), "
                f"{symbols} symbols equal to the "
                f"bits (sign {signs.pop()}), C/N0 {got:.2f} dB-Hz (float {ref:.2f}, signal "
                f"{truth_db:.2f})")
