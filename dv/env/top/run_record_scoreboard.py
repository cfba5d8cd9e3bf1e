"""Scoreboard of the epoch records of channels that are started more than once (host STARTs and
acquisition handovers): each run of a channel is told apart by the record's run generation.
Reads (ring index, bytes) from EpochRingHost through an analysis FIFO and compares every
record bit for bit with the model's record of the same channel, generation and epoch (in epoch
order). A record of a generation no run of the channel has, a record of an older run after one
of the channel's newer run, or a record beyond the model's samples fails the test. Records of
the channels in `ignored` (channels a test runs only as load, with no model) are counted per
channel and not compared."""

from __future__ import annotations

import pyuvm

import acg_model


class RunRecordScoreboard(pyuvm.uvm_component):
    """ConfigDB: "dma_cfg". expect(chan, gen, records, required) gives one run's expected
    records (bytes, epoch order); `required` of them must arrive."""

    def build_phase(self):
        self.cfg = pyuvm.ConfigDB().get(self, "", "dma_cfg")
        self.fifo = pyuvm.uvm_tlm_analysis_fifo("fifo", self)
        self.expected: dict[tuple[int, int], list[bytes]] = {}
        self.required: dict[tuple[int, int], int] = {}
        self.got: dict[tuple[int, int], list[bytes]] = {}
        self.newest: dict[int, int] = {}     # channel -> generation of its newest run expected
        self.arrivals: dict[int, list] = {}  # channel -> (ring index, generation) in order
        self.announced: dict[tuple[int, int], int] = {}  # run -> order of announcement
        self.waiting: dict[tuple[int, int], list] = {}  # records of runs not yet announced
        self.errors: list[str] = []
        self.records = 0
        self.ignored: set[int] = set()
        self.ignored_count: dict[int, int] = {}

    def expect(self, chan: int, gen: int, records: list[bytes], required: int) -> None:
        """A run of the channel started with this generation (records from its first epoch)."""
        self.newest[chan] = gen
        self.announced[(chan, gen)] = len(self.announced)
        self.expected[(chan, gen)] = list(records)
        self.required[(chan, gen)] = required
        self.got[(chan, gen)] = []
        for index, data in self.waiting.pop((chan, gen), []):
            self.check(index, data, counted=True)

    async def run_phase(self):
        while True:
            index, data = await self.fifo.get()
            self.check(index, data)

    def fail(self, message: str) -> None:
        self.errors.append(message)
        self.logger.error(message)

    def check(self, index: int, data: bytes, counted: bool = False) -> None:
        nf = self.cfg["num_fingers"]
        fields = acg_model.unpack_epoch_record(data, nf)
        chan, gen = fields["chan"], fields["gen"]
        if chan in self.ignored:
            self.ignored_count[chan] = self.ignored_count.get(chan, 0) + 1
            return
        key = (chan, gen)
        if not counted:
            self.records += 1
            self.arrivals.setdefault(chan, []).append((index, gen))
        if key not in self.expected:
            self.waiting.setdefault(key, []).append((index, data))
            return
        got = self.got[key]
        n = len(got)
        if n >= len(self.expected[key]):
            self.fail(f"record {index}: channel {chan} generation {gen} epoch "
                      f"{fields['epoch_idx']} beyond the {len(self.expected[key])} epochs the "
                      f"model has samples for")
            return
        want = self.expected[key][n]
        if data != want:
            exp = acg_model.unpack_epoch_record(want, nf)
            diff = [f"{k} {fields[k]} (model {exp[k]})" for k in exp if fields[k] != exp[k]]
            self.fail(f"record {index}: channel {chan} generation {gen}, epoch {n} of the run "
                      f"differs from the model: " + ", ".join(diff))
        got.append(data)

    def count(self, chan: int, gen: int) -> int:
        return len(self.got.get((chan, gen), []))

    def complete(self) -> bool:
        return all(len(self.got[k]) >= self.required[k] for k in self.expected)

    def final_check(self) -> None:
        for (chan, gen), recs in self.waiting.items():
            fields = acg_model.unpack_epoch_record(recs[0][1], self.cfg["num_fingers"])
            self.fail(f"record {recs[0][0]}: channel {chan} epoch {fields['epoch_idx']} "
                      f"carries generation {gen}, which no run of the channel has (newest "
                      f"{self.newest.get(chan)}; {len(recs)} such records)")
        self.waiting.clear()
        for chan, seen in self.arrivals.items():
            newest = -1
            for index, gen in seen:
                order = self.announced.get((chan, gen), -1)
                if order < newest:
                    self.fail(f"record {index}: channel {chan} generation {gen} after a record "
                              "of a run started later")
                newest = max(newest, order)
        if self.errors:
            raise AssertionError(f"{len(self.errors)} record errors, first: {self.errors[0]}")
        missing = {k: self.required[k] - len(self.got[k]) for k in self.expected
                   if len(self.got[k]) < self.required[k]}
        if missing:
            raise AssertionError("records missing (channel, generation: count): " +
                                 ", ".join(f"{c}, {g}: {n}" for (c, g), n in missing.items()))
