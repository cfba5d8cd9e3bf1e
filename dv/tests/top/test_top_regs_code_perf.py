"""acg_top finger profiles and performance counters (registers page, "Finger profiles" and
"Scheduler and performance").

Profiles: random legal finger functions (codes of finger_weight_e, at most four nonzero weights
over the 16 taps, packed by the reference model) in every finger of every profile, read back
with the reserved bits cleared; refused with SLVERR, leaving the finger unchanged: a weight
code outside finger_weight_e in either half, five nonzero weights in one half, and a half that
brings the merged finger function to five nonzero weights.

Performance: with counting enabled PERF_CYCLES advances by the core cycles elapsed between two
reads (measured from simulated time), with counting disabled it holds; writing bit 1 clears
every counter (bit 1 reads 0); with no channel running LANE_BUSY and LANE_SLOTS stay 0.
"""

import pyuvm
from cocotb.utils import get_sim_time

import acg_model
import acg_model.params as mp
from env.regs import regmap as rm
from env.regs.regs_bus import OKAY, SLVERR
from env.regs.regs_test_base import RegsTestBase

LEGAL_NONZERO = (0b001, 0b010, 0b110, 0b111)
ILLEGAL_CODES = (0b011, 0b100, 0b101)
# Tolerance of the cycle count between two reads: the synchronizer stages of the two crossings
# vary by up to a cycle each way per read.
CYCLE_TOLERANCE = 6


def pack(codes) -> tuple[int, int]:
    """(LO, HI) of 16 raw 3-bit codes (tap j in [3j+2:3j] of LO for j < 10, HI otherwise)."""
    lo = sum(c << (3 * j) for j, c in enumerate(codes[:10]))
    hi = sum(c << (3 * j) for j, c in enumerate(codes[10:]))
    return lo, hi


@pyuvm.test()
class TopRegsCodePerfTest(RegsTestBase):
    """Profile legality and the performance counters."""

    WATCHDOG_CYCLES = 4_000_000

    async def run_body(self):
        await self.check_profiles()
        await self.check_perf()

    # ---- Profiles ------------------------------------------------------------------------------
    def random_weights(self) -> list[int]:
        weights = [0] * mp.DELAY_TAPS
        for tap in self.rng.sample(range(mp.DELAY_TAPS), self.rng.randint(0, 4)):
            weights[tap] = mp.WEIGHT_CODES[self.rng.choice(LEGAL_NONZERO)]
        return weights

    async def check_profiles(self):
        cfg = self.cfg
        table = {}
        for p in range(cfg["num_profiles"]):
            for f in range(cfg["num_fingers"]):
                # Reset 0: with HI still empty, neither write makes an intermediate finger
                # function with more than four nonzero weights.
                lo, hi = acg_model.profile_regs(self.random_weights())
                reserved_lo = self.rng.getrandbits(2) << 30
                reserved_hi = self.rng.getrandbits(14) << 18
                await self.expect_write(rm.profile_lo(p, f), lo | reserved_lo, OKAY,
                                        f"PROFILE_LO[{p}][{f}]")
                await self.expect_write(rm.profile_hi(p, f), hi | reserved_hi, OKAY,
                                        f"PROFILE_HI[{p}][{f}]")
                table[(p, f)] = (lo, hi)
        for (p, f), (lo, hi) in table.items():
            got = (await self.expect_read(rm.profile_lo(p, f), OKAY, "PROFILE_LO"),
                   await self.expect_read(rm.profile_hi(p, f), OKAY, "PROFILE_HI"))
            assert got == (lo, hi), f"profile {p} finger {f} reads {got[0]:#x}/{got[1]:#x}, " \
                f"wrote {lo:#x}/{hi:#x}"
        self.report(f"{len(table)} legal finger functions read back")
        # Refusals on the last finger of the last profile.
        p, f = cfg["num_profiles"] - 1, cfg["num_fingers"] - 1
        lo_addr, hi_addr = rm.profile_lo(p, f), rm.profile_hi(p, f)
        lo3, _ = pack([0b001, 0b111, 0b010] + [0] * 13)          # three nonzero in LO
        _, hi1 = pack([0] * 10 + [0b110] + [0] * 5)              # one nonzero in HI
        _, hi2 = pack([0] * 10 + [0b110, 0, 0b001] + [0] * 3)    # two nonzero in HI
        await self.expect_write(hi_addr, 0, OKAY, "empty HI")
        await self.expect_write(lo_addr, lo3, OKAY, "three in LO")
        await self.expect_write(hi_addr, hi1, OKAY, "one in HI: four in all")
        cases = []
        for code in ILLEGAL_CODES:
            tap = self.rng.randrange(10)
            codes = [0] * 16
            codes[tap] = code
            cases.append(("LO", pack(codes)[0], f"code {code:03b} at tap {tap}"))
            tap = 10 + self.rng.randrange(6)
            codes = [0] * 16
            codes[tap] = code
            cases.append(("HI", pack(codes)[1], f"code {code:03b} at tap {tap}"))
        cases.append(("LO", pack([0b001] * 5 + [0] * 11)[0], "five nonzero in LO"))
        cases.append(("HI", hi2, "two in HI with three in LO: five merged"))
        cases.append(("LO", pack([0b010] * 4 + [0] * 12)[0], "four in LO with one in HI"))
        for half, value, what in cases:
            addr = lo_addr if half == "LO" else hi_addr
            await self.expect_write(addr, value, SLVERR, f"profile {p} finger {f}: {what}")
            got = (await self.expect_read(lo_addr, OKAY, "PROFILE_LO"),
                   await self.expect_read(hi_addr, OKAY, "PROFILE_HI"))
            assert got == (lo3, hi1), f"profile {p} finger {f} changed by a refused write " \
                f"({what}): {got[0]:#x}/{got[1]:#x}"
        self.report(f"{len(cases)} illegal finger functions refused")

    # ---- Performance counters --------------------------------------------------------------
    async def timed_cycles(self) -> tuple[int, float]:
        value = await self.expect_read(rm.PERF_CYCLES, OKAY, "PERF_CYCLES")
        return value, get_sim_time("ps") / self.tb_cfg.core_ps

    async def check_perf(self):
        lanes = self.cfg["num_lanes"]
        await self.expect_write(rm.PERF_CTRL, 0x2, OKAY, "PERF_CTRL clear")
        assert await self.expect_read(rm.PERF_CTRL, OKAY, "PERF_CTRL") == 0, \
            "PERF_CTRL bit 1 must read 0, counting off"
        counters = [rm.PERF_CYCLES] + [rm.lane_busy(k) for k in range(lanes)] \
            + [rm.lane_slots(k) for k in range(lanes)]
        for addr in counters:
            got = await self.expect_read(addr, OKAY, f"{addr:#07x}")
            assert got == 0, f"counter {addr:#07x} = {got} after the clear"
        # Counting enabled.
        await self.expect_write(rm.PERF_CTRL, 0x1, OKAY, "PERF_CTRL enable")
        assert await self.expect_read(rm.PERF_CTRL, OKAY, "PERF_CTRL") == 1
        c0, t0 = await self.timed_cycles()
        for _ in range(4):
            await self.bus.gap(self.rng, 200)
            c1, t1 = await self.timed_cycles()
            elapsed = t1 - t0
            assert abs((c1 - c0) - elapsed) <= CYCLE_TOLERANCE, f"PERF_CYCLES advanced " \
                f"{c1 - c0} while {elapsed:.1f} core cycles passed"
            c0, t0 = c1, t1
        # Counting disabled: the count holds.
        await self.expect_write(rm.PERF_CTRL, 0x0, OKAY, "PERF_CTRL disable")
        h0 = await self.expect_read(rm.PERF_CYCLES, OKAY, "PERF_CYCLES")
        assert h0 >= c0, f"PERF_CYCLES went back from {c0} to {h0}"
        await self.core_cycles(300)
        h1 = await self.expect_read(rm.PERF_CYCLES, OKAY, "PERF_CYCLES")
        assert h1 == h0, f"PERF_CYCLES moved from {h0} to {h1} with counting disabled"
        # Clear and enable in one write: counting restarts from 0.
        _, t_clear = await self.timed_cycles()
        await self.expect_write(rm.PERF_CTRL, 0x3, OKAY, "PERF_CTRL clear and enable")
        c2, t2 = await self.timed_cycles()
        assert c2 < t2 - t_clear + CYCLE_TOLERANCE, f"PERF_CYCLES {c2} after a clear " \
            f"{t2 - t_clear:.1f} core cycles earlier"
        assert c2 > 0, "PERF_CYCLES does not count after clear and enable"
        for addr in counters[1:]:
            got = await self.expect_read(addr, OKAY, f"{addr:#07x}")
            assert got == 0, f"lane counter {addr:#07x} = {got} with no channel running"
        await self.expect_write(rm.PERF_CTRL, 0x0, OKAY, "PERF_CTRL off")
        self.report("performance counters: count, hold and clear as specified")
