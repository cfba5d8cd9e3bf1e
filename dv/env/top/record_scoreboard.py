"""Scoreboard of the epoch records at the top level: reads (ring index, bytes) from
EpochRingHost through an analysis FIFO and compares each record bit for bit with the
reference model's record of the same channel and epoch; records of one channel must come in
epoch order. At the end every expected record must have arrived. With `gaps` set (a test whose
ring is stopped on an error and enabled again, so that the records of the stopped run are
dropped and counted in RING_DROPPED) a channel's records may skip epochs: each must equal the
model's record of the epoch its epoch index names, in increasing epoch order."""

from __future__ import annotations

import pyuvm

import acg_model


class RecordScoreboard(pyuvm.uvm_component):
    """ConfigDB: "dma_cfg". expect(chan, records) gives a channel's expected records (bytes, in
    epoch order); `required` of them must arrive, later ones only have to match if they do."""

    def build_phase(self):
        self.cfg = pyuvm.ConfigDB().get(self, "", "dma_cfg")
        self.fifo = pyuvm.uvm_tlm_analysis_fifo("fifo", self)
        self.expected: dict[int, list[bytes]] = {}
        self.required: dict[int, int] = {}
        self.got: dict[int, list[bytes]] = {}
        self.errors: list[str] = []
        self.records = 0
        self.gaps = False
        self.gap_ok: set[int] = set()
        self.lost: dict[int, int] = {}
        self.positions: dict[int, dict[int, int]] = {}   # chan -> epoch index -> position
        self.next_pos: dict[int, int] = {}

    def expect(self, chan: int, records: list[bytes], required: int) -> None:
        """A channel (re)started: its records from its first epoch on."""
        self.expected[chan] = list(records)
        self.required[chan] = required
        self.got[chan] = []
        nf = self.cfg["num_fingers"]
        self.positions[chan] = {acg_model.unpack_epoch_record(r, nf)["epoch_idx"]: n
                                for n, r in enumerate(records)}
        self.next_pos[chan] = 0

    def allow_gap(self) -> None:
        """The ring was reset while its channels ran on: each channel's next record may be a
        later epoch than the one expected next (the records in between were lost with the
        ring, counted in `lost`), never an earlier one; from then on none is lost again."""
        self.gap_ok = set(self.expected)

    def clear(self) -> None:
        """The design was reset: no channel is expected any more."""
        self.expected.clear()
        self.required.clear()
        self.got.clear()

    async def run_phase(self):
        while True:
            index, data = await self.fifo.get()
            self.check(index, data)

    def fail(self, message: str) -> None:
        self.errors.append(message)
        self.logger.error(message)
        raise AssertionError(message)

    def check(self, index: int, data: bytes) -> None:
        self.records += 1
        nf = self.cfg["num_fingers"]
        fields = acg_model.unpack_epoch_record(data, nf)
        chan = fields["chan"]
        if fields["type"] != 0x01:
            self.fail(f"record {index}: type {fields['type']:#x}, not an epoch record")
        if chan not in self.expected:
            self.fail(f"record {index}: channel {chan} was never started")
        got = self.got[chan]
        n = self.next_pos[chan]
        if self.gaps:
            n = self.positions[chan].get(fields["epoch_idx"], len(self.expected[chan]))
            if n < self.next_pos[chan]:
                self.fail(f"record {index}: channel {chan} epoch {fields['epoch_idx']} after "
                          f"epoch position {self.next_pos[chan] - 1}: not in epoch order")
        elif chan in self.gap_ok:
            self.gap_ok.discard(chan)
            if data in got:
                self.fail(f"record {index}: channel {chan} epoch {fields['epoch_idx']} repeats "
                          f"a record delivered before the reset")
            later = self.expected[chan][n:]
            if data in later:
                skip = later.index(data)
                self.lost[chan] = self.lost.get(chan, 0) + skip
                got.extend([b""] * skip)
                n += skip
        if n >= len(self.expected[chan]):
            self.fail(f"record {index}: channel {chan} epoch {fields['epoch_idx']} beyond the "
                      f"{len(self.expected[chan])} epochs the model has samples for")
        want = self.expected[chan][n]
        if data != want:
            exp = acg_model.unpack_epoch_record(want, nf)
            diff = [f"{k} {fields[k]} (model {exp[k]})" for k in exp if fields[k] != exp[k]]
            self.fail(f"record {index}: channel {chan}, epoch {n} of the channel differs from "
                      f"the model: " + ", ".join(diff))
        got.append(data)
        self.next_pos[chan] = n + 1

    def complete(self) -> bool:
        return all(len(self.got[c]) >= self.required[c] for c in self.expected)

    def missing(self) -> dict:
        return {c: self.required[c] - len(self.got[c]) for c in self.expected
                if len(self.got[c]) < self.required[c]}

    def final_check(self) -> None:
        if self.errors:
            raise AssertionError(self.errors[0])
        if not self.complete():
            self.fail(f"records missing per channel: {self.missing()}")
