"""Results DMA write-data utilization at the specified interconnect latency (unit page,
"Bursts in flight and the response latency": the target of at least 80 %, aim 95 %, holds for
write-response latencies up to L = 256 bus cycles with in-order responses per ID and AWREADY
and WREADY not withheld). The memory answers every write burst exactly 256 bus cycles after its
last W beat and withholds nothing; coalesced epoch records (count 16) arrive a little faster than
the bus takes them into a ring of 256 slots that the host releases promptly. Utilization is the
fraction of bus cycles with a W handshake from the first to the last W beat; the test prints
`FIGURE dma_util_latency256[_w] <v> % target >=80` and fails below the target. The monitor's
handshakes confirm the latency (every burst's B at least 256 cycles after its last W beat), and
no record may be dropped (the ring always has a free slot)."""

import pyuvm

from env.regs import regmap as rm
from env.dma.dma_order_case import write_bursts
from env.dma.dma_stream_case import coalesced_stream
from env.dma.dma_test_base import DmaTestBase

LATENCY = 256
TARGET = 80.0
MOONSHOT = 95.0
RECORDS = 480


@pyuvm.test()
class DmaUtilLatencyTest(DmaTestBase):
    SEED = 2111
    MEM_PROFILE = "latency256"

    def latencies(self) -> list[int]:
        """B handshake cycle minus last W cycle, per burst, pairing B with bursts per ID."""
        bursts = write_bursts(self.sb)
        per_id = {}
        for bid, _, _, last in bursts:
            per_id.setdefault(bid, []).append(last)
        taken = {bid: 0 for bid in per_id}
        out = []
        for bid, _, cycle, _ in self.sb.b_log:
            n = taken.get(bid, 0)
            if bid in per_id and n < len(per_id[bid]):
                out.append(cycle - per_id[bid][n])
                taken[bid] = n + 1
        return out

    async def run_body(self):
        r = rm.RING_EPOCH
        ring = self.sb.rings[r]
        res = await coalesced_stream(self, RECORDS, 400_000)
        lat = self.latencies()
        suffix = "" if self.cfg_name == "handset" else "_w"
        self.report(f"util latency: {res.beats} W beats in {res.span} bus cycles, {res.bursts} "
                    f"bursts of {res.mean_beats:.1f} beats on average, write-response latency "
                    f"{min(lat)}..{max(lat)} bus cycles, at most "
                    f"{self.sb.max_in_flight[r]} bursts in flight, {ring.consumed} records "
                    f"written, {ring.skipped} dropped; moonshot {MOONSHOT:.0f} % "
                    f"{'reached' if res.util >= MOONSHOT else 'not reached'}")
        self.report(f"FIGURE dma_util_latency{LATENCY}{suffix} {res.util:.1f} % target "
                    f">={TARGET:.0f}")
        assert min(lat) >= LATENCY, f"a write response came {min(lat)} cycles after its last " \
            f"W beat: the memory did not apply the latency"
        assert res.util >= TARGET, f"write-data utilization {res.util:.1f} % below the " \
            f"{TARGET:.0f} % target at a {LATENCY}-cycle write-response latency"
        assert ring.skipped == 0, f"{ring.skipped} records dropped with a free slot"
