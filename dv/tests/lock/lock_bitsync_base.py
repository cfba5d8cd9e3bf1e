"""Bit synchronization by energy search on GPS L1 C/A channels at 35 dB-Hz (1 ms epochs, 20 ms
bits, mode 1 with L = M = 20 and the unit's reset parameters), one channel per bit offset
0 .. 19, in rounds of as many channels as the configuration has (each round a new run
generation from epoch 0). Every output bit-exact against the model. Collected per offset: the
epoch at which bit_sync is first reported, the edge the design reports (LOCK_RB3 after a READ),
the valid symbols against the transmitted bits and the floating-point demodulation, and the
float energy search's edge on the same epochs."""

from __future__ import annotations

from acg_indep import lock_float as lf
from acg_model import lock
from lock_test_base import LockTestBase

CN0 = 35.0
EPOCHS = 4000
L = 20


class LockBitSyncBase(LockTestBase):
    SEED = 31

    async def run_offsets(self):
        per_round = min(self.NC, 20)
        self.results = {}
        for first in range(0, 20, per_round):
            offsets = list(range(first, min(20, first + per_round)))
            sigs = {}
            for n, off in enumerate(offsets):
                chan = (n * (5 if self.NC >= 100 else 1)) % self.NC
                sigs[chan] = (off, self.signal(EPOCHS, cn0_dbhz=CN0, bit_offset=off,
                                               phase0=0.02 * (off % 5), seed=1000 + off))
                await self.program(chan, **self.params(mode=1))
            gen = first // per_round
            seen = {c: len(self.outputs(c)) for c in sigs}    # earlier rounds' outputs
            await self.send_channels([s.epochs(c, gen=gen) for c, (_, s) in sigs.items()])
            for chan, (off, sig) in sigs.items():
                await self.command(lock.CMD_READ << 8 | chan)
                rb3 = await self.regs.read(lock.REG_LOCK_RB + 12)
                self.results[off] = self.evaluate(chan, sig, (rb3 >> 8) & 0x1F, seen[chan])
        self.final()

    def evaluate(self, chan, sig, edge, seen=0) -> dict:
        """The round's outputs of the channel: those after the seen of earlier rounds."""
        outs = self.outputs(chan)[seen:]
        assert len(outs) == EPOCHS, f"channel {chan}: {len(outs)} outputs, {EPOCHS} sent"
        sync = [bool(lk["status"] & lock.ST_SYNC) for _, lk in outs]
        first = sync.index(True) if any(sync) else None
        i, q = sig.prompt()
        truth = dict(sig.symbols())
        flt = {last: bit for last, bit, _ in lf.symbols(i, lf.bit_sync(i, q))}
        valid = [(k, lk) for k, (_, lk) in enumerate(outs) if lk["sym_valid"]]
        ends = [k for k, (_, lk) in enumerate(outs) if lk["sym_end"]]
        errors = sum(1 for k, lk in valid if lk["sym_bit"] != truth.get(k, -1))
        float_diff = sum(1 for k, lk in valid if lk["sym_bit"] != flt.get(k, -1))
        return dict(first=first, edge=edge, kept=first is not None and all(sync[first:]),
                    float_edge=lf.bit_sync(i, q), symbols=len(valid), errors=errors,
                    float_diff=float_diff, ends_ok=all(k in truth for k in ends),
                    min_symbols=0 if first is None else (EPOCHS - first) // L - 2)
