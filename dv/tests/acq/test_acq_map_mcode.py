"""Acquisition, memory codes: jobs whose codes are read from system memory (random chips,
32 to 255 chips and one longer code, at 16-byte aligned addresses, one and two code groups,
BOC on one of them), at each rate, with map dump; the satellites of the band carry the same
chips. Maps and job-done records bit-exact against the reference model; every memory-code
read must lie within the code's bytes."""

import pyuvm

from env.acq import acq_stim as st
from env.acq.acq_test_base import MCODE_BASE, AcqTestBase


@pyuvm.test()
class AcqMapMcodeTest(AcqTestBase):
    SEED = 4303

    async def run_body(self):
        rng = self.rng
        band_len = 12_000
        lengths = [rng.randint(32, 255) for _ in range(3)] + [1000]
        codes = [st.memory_code(rng, self.mem, MCODE_BASE + 0x800 * k, n)
                 for k, n in enumerate(lengths)]
        sats = [dict(chips=st.code_chips(c, self.mem), doppler_hz=rng.uniform(-1000, 1000),
                     code_phase_chips=rng.uniform(0, int(c.code_len)),
                     amplitude=rng.uniform(0.4, 0.9)) for c in codes[:3]]
        await self.play_signal(sats, band_len)
        await self.enable_queue(log2_size=3)
        descs = []
        for k, rate in enumerate((0, 1, 2, 0, 1, 2)):
            groups = k % 2
            chosen = rng.sample(codes, 1 << groups)
            if k == 3:
                chosen[0] = codes[3]
                chosen[0].boc_en = 1
            descs.append(st.random_desc(rng, self.acq, tag=0x40 + k, codes=chosen,
                                        band_len=band_len, rate=rate, groups=groups,
                                        dopp_hz=sats[0]["doppler_hz"]))
        await self.submit(descs, note="memory codes")
        await self.wait_jobs(limit_cycles=600_000)
        await self.final_checks()
        spans = [(int(c.mcode_addr), int(c.mcode_addr) + -(-int(c.code_len) // 8)) for c in codes]
        for item in self.memory.served:
            lo = item.addr
            in_ring = self.ring_base <= lo < self.ring_base + self.ring_size * 128
            if not in_ring and not any(a <= lo < b for a, b in spans):
                raise AssertionError(f"{item}: neither a descriptor slot nor a memory code")
        reads = [it for it in self.memory.served if not
                 self.ring_base <= it.addr < self.ring_base + self.ring_size * 128]
        assert reads, "no memory-code read was seen"
