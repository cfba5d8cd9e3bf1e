"""acg_lock: bit synchronization by energy search at each of the 20 bit offsets at 35 dB-Hz
(lock_bitsync_base): the design finds the true edge (the bin of the epochs that end a bit,
offset - 1 mod 20) at every offset and keeps it, never before the page's earliest decision
(the first round ends at k = 2 L - 1, then NCONF rounds of votes), the float energy search
agrees, every symbol end is a true bit end, and every valid symbol equals the transmitted bit
and the floating-point demodulation. Prints `FIGURE lock_ber_35dbhz <errors / symbols> target
<=<p>`, p the bit error probability of coherent BPSK with 20 ms bits at 35 dB-Hz from the float
reference (the unit page states no symbol error rate; see doc/known_issues.rst)."""

import pyuvm

from acg_indep import lock_float as lf
from lock_bitsync_base import CN0, L, LockBitSyncBase


@pyuvm.test()
class LockBitSyncTest(LockBitSyncBase):
    async def run_phase(self):
        self.raise_objection()
        await self.start()
        await self.run_offsets()
        earliest = 2 * L - 1 + 49 * L
        problems = []
        symbols = errors = 0
        for off, r in sorted(self.results.items()):
            self.report(f"offset {off}: bit sync at epoch {r['first']}, edge {r['edge']}, "
                        f"{r['symbols']} symbols, {r['errors']} errors")
            want = (off - 1) % L
            if r["first"] is None or not r["kept"]:
                problems.append(f"offset {off}: bit sync not found or not kept")
                continue
            if r["edge"] != want or r["float_edge"] != off:
                problems.append(f"offset {off}: edge {r['edge']} (true {want}), float search "
                                f"{r['float_edge']}")
            if r["first"] < earliest:
                problems.append(f"offset {off}: bit sync at epoch {r['first']}, before the "
                                f"earliest decision at {earliest}")
            if not r["ends_ok"] or r["symbols"] < r["min_symbols"]:
                problems.append(f"offset {off}: symbol ends off the bit ends or too few "
                                f"symbols ({r['symbols']})")
            if r["float_diff"]:
                problems.append(f"offset {off}: {r['float_diff']} symbols differ from the "
                                f"float demodulation")
            symbols += r["symbols"]
            errors += r["errors"]
        bound = lf.ber_bound_bpsk(CN0, 0.02)
        ber = errors / max(1, symbols)
        suffix = "" if self.cfg_name == "handset" else "_w"
        self.report(f"FIGURE lock_ber_35dbhz{suffix} {ber:.2e} errors/bit target <={bound:.1e}")
        if ber > bound:
            problems.append(f"{errors} symbol errors in {symbols}")
        assert not problems, "; ".join(problems)
        self.drop_objection()
